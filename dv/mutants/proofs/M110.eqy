[gold]
read_slang -D SYNTHESIS -I rtl/pkg rtl/pkg/ctm_pkg.sv rtl/prim/ctm_sync.sv rtl/prim/ctm_reset_sync.sv rtl/prim/ctm_clock_gate.sv rtl/endpoint/ctm_ep_cfg.sv rtl/endpoint/ctm_ep_shift.sv rtl/endpoint/ctm_ep_compare.sv rtl/endpoint/ctm_ep_misr.sv rtl/endpoint/ctm_ep_sign.sv rtl/endpoint/ctm_ep_unload.sv rtl/endpoint/ctm_ep_wrap.sv rtl/endpoint/ctm_ep_core.sv --top ctm_ep_core
prep -top ctm_ep_core -flatten
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -I rtl/pkg rtl/pkg/ctm_pkg.sv rtl/prim/ctm_sync.sv rtl/prim/ctm_reset_sync.sv rtl/prim/ctm_clock_gate.sv rtl/endpoint/ctm_ep_cfg.sv rtl/endpoint/ctm_ep_shift.sv rtl/endpoint/ctm_ep_compare.sv rtl/endpoint/ctm_ep_misr.sv rtl/endpoint/ctm_ep_sign.sv rtl/endpoint/ctm_ep_unload.sv rtl/endpoint/ctm_ep_wrap.sv ctm_ep_core_mutant.sv --top ctm_ep_core_mutant
rename ctm_ep_core_mutant ctm_ep_core
prep -top ctm_ep_core -flatten
memory_map
opt_clean

[strategy sat]
use sat
depth 5

# Keep the dispatch to the shift control out of the matched points, so that the partition of
# the unload take reaches the flops that both its valid and the ready of the shift control decode
[match ctm_ep_core]
gold-nomatch shift_valid
gold-nomatch shift_ready
gold-nomatch shift_cmd
gold-nomatch blocked
gold-nomatch shift_busy
gold-nomatch u_shift.cmd_valid_i
gold-nomatch u_shift.cmd_i
gold-nomatch u_shift.cmd_ready_o
gold-nomatch u_shift.accept
gold-nomatch u_shift.accept_window
gold-nomatch u_shift.busy_o
gate-nomatch shift_valid
gate-nomatch shift_ready
gate-nomatch shift_cmd
gate-nomatch blocked
gate-nomatch shift_busy
gate-nomatch u_shift.cmd_valid_i
gate-nomatch u_shift.cmd_i
gate-nomatch u_shift.cmd_ready_o
gate-nomatch u_shift.accept
gate-nomatch u_shift.accept_window
gate-nomatch u_shift.busy_o
