-f dv/top/top.f
