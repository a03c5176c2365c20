# Compare the slicer with the commit stage behind it, wired as ctm_endpoint wires them. The slicer's
# queue entry and ends-only flag feed only the commit stage there, and every other slicer output
# leaves the pair.
[gold]
read_slang -D SYNTHESIS -I rtl/pkg rtl/pkg/ctm_pkg.sv rtl/endpoint/ctm_ep_slicer.sv rtl/endpoint/ctm_ep_commit.sv --top slicer_commit <<EOT
module slicer_commit
  import ctm_pkg::*;
(
    input logic clk_i, rst_ni, ep_up_i, heartbeat_i,
    input ep_group_t group_i,
    input ep_shape_t shape_i,
    input logic [15:0] length_i,
    input logic shift_hdr_i,
    input logic [15:0] shift_groups_i,
    input logic word_valid_i,
    input fwd_t word_i,
    output logic word_ready_o,
    input logic req_valid_i,
    input cmd_t req_i,
    input word_t req_expected_i,
    output logic req_ready_o,
    input logic [5:0] queue_free_i,
    input logic queue_up_i, queue_ready_i, core_idle_i,
    output logic queue_valid_o,
    output cmd_t queue_cmd_o,
    output logic [1:0] dropped_o,
    output logic idle_o
);
  logic slice_valid;
  cmd_t slice_cmd;
  logic ends_only;
  ctm_ep_slicer #(.MAX_CHAINS(CHANS), .FREE_W(6)) u_slicer (.*, .queue_valid_o(slice_valid), .queue_cmd_o(slice_cmd), .ends_only_o(ends_only));
  ctm_ep_commit #(.QUEUE_DEPTH(32), .FREE_W(6)) u_commit (.*, .ends_only_i(ends_only), .slice_valid_i(slice_valid), .slice_cmd_i(slice_cmd));
endmodule
EOT
prep -top slicer_commit -flatten
opt_clean

# Swap in the mutant slicer with a configuration, so that both copies keep the same names
[gate]
read_slang -D SYNTHESIS -I rtl/pkg rtl/pkg/ctm_pkg.sv rtl/endpoint/ctm_ep_slicer.sv rtl/endpoint/ctm_ep_commit.sv ctm_ep_slicer_mutant.sv --top mutant_pair <<EOT
module slicer_commit
  import ctm_pkg::*;
(
    input logic clk_i, rst_ni, ep_up_i, heartbeat_i,
    input ep_group_t group_i,
    input ep_shape_t shape_i,
    input logic [15:0] length_i,
    input logic shift_hdr_i,
    input logic [15:0] shift_groups_i,
    input logic word_valid_i,
    input fwd_t word_i,
    output logic word_ready_o,
    input logic req_valid_i,
    input cmd_t req_i,
    input word_t req_expected_i,
    output logic req_ready_o,
    input logic [5:0] queue_free_i,
    input logic queue_up_i, queue_ready_i, core_idle_i,
    output logic queue_valid_o,
    output cmd_t queue_cmd_o,
    output logic [1:0] dropped_o,
    output logic idle_o
);
  logic slice_valid;
  cmd_t slice_cmd;
  logic ends_only;
  ctm_ep_slicer #(.MAX_CHAINS(CHANS), .FREE_W(6)) u_slicer (.*, .queue_valid_o(slice_valid), .queue_cmd_o(slice_cmd), .ends_only_o(ends_only));
  ctm_ep_commit #(.QUEUE_DEPTH(32), .FREE_W(6)) u_commit (.*, .ends_only_i(ends_only), .slice_valid_i(slice_valid), .slice_cmd_i(slice_cmd));
endmodule
config mutant_pair;
  design slicer_commit;
  instance slicer_commit.u_slicer use ctm_ep_slicer_mutant;
endconfig
EOT
prep -top slicer_commit -flatten
opt_clean

[strategy sat]
use sat
depth 5

# Keep the mutated commit bit out of the matched points. The commit stage replaces the bit in
# every entry that it queues and reads it nowhere else.
[match slicer_commit]
gold-nomatch slice_cmd
gold-nomatch u_slicer.queue_cmd_o
gold-nomatch u_commit.slice_cmd_i
gate-nomatch slice_cmd
gate-nomatch u_slicer.queue_cmd_o
gate-nomatch u_commit.slice_cmd_i
