+define+MW_ACQ_GROUPS=2
+define+MW_ACQ_BINS=5
+define+MW_ACQ_MS=1
-f dv/tb/acq/acq.f
