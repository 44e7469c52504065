-f dv/top/ctl_common/ctl_wr.f
-GLANES=8
