+define+MW_ACQ_GROUPS=16
+define+MW_ACQ_BINS=1
+define+MW_ACQ_MS=1
-f dv/tb/acq/acq.f
