+define+MHJ_SMALL
-f dv/top/files.f
