-f dv/unit/common/macros.f
-f dv/unit/common/fifo.f
