+incdir+dv/unit/common
-f rtl/pdl_rollback.f
-f dv/macros/macros.f
