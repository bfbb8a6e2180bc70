+define+LUG_BUILD_SMALL
-f dv/unit/work/tb_lug_work.f
