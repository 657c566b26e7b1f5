+define+EDG_GATE_LEVEL
-Iinclude
rtl/edg_pkg.sv
-f dv/gate/macro_models.f
