-f ${CTM_ROOT}/rtl/pkg.f
${CTM_ROOT}/rtl/seq/ctm_sequencer.sv
${CTM_ROOT}/rtl/seq/ctm_bcast_root.sv
${CTM_ROOT}/rtl/egress/ctm_egress.sv
${CTM_ROOT}/dv/tb_sequencer/tb_sequencer.sv
