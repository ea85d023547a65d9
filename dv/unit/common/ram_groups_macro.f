-f dv/unit/common/macros.f
-f dv/unit/common/ram_groups.f
