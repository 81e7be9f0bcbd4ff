+define+ASU_REDUCED
-f dv/tb/files.f
