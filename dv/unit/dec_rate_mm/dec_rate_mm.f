-f dv/unit/dec/dec.f
