-f ${CTM_ROOT}/rtl/pkg.f
${CTM_BUILD}/test/gate_smoke/gen/ctm_top_pin_gates.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v
${CTM_ROOT}/dv/gate_smoke/ctm_top_pin.sv
-f ${CTM_ROOT}/dv/env/env.f
${CTM_BUILD}/test/gate_smoke/gen/ctm_tile_logic_gates.v
${CTM_ROOT}/dv/gate_smoke/gate_smoke.sv
