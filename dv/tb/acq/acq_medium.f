+define+MW_ACQ_GROUPS=2
+define+MW_ACQ_BINS=3
+define+MW_ACQ_MS=2
-f dv/tb/acq/acq.f
