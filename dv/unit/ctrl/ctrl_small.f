+define+LUG_BUILD_SMALL
-f dv/unit/ctrl/ctrl.f
