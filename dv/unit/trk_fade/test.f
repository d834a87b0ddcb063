-f dv/unit/trk_loops/test.f
