-f ${CTM_ROOT}/rtl/pkg.f
-f ${CTM_ROOT}/rtl/prim.f
-f ${CTM_ROOT}/rtl/units.f
