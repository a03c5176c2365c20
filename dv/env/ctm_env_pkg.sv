// Top-level test environment package

package ctm_env_pkg;
  timeunit 1ps; timeprecision 1ps;

  import "DPI-C" function int unsigned ctm_zlib_crc32_word(
    input int unsigned crc,
    input int unsigned word
  );
  import "DPI-C" function string ctm_env_getenv(input string name);
  import "DPI-C" function int ctm_env_error_count();

  `include "ctm_env_util.svh"

  // Clock and fault settings that the harness reads procedurally. They sit here rather than in
  // the interface because every interface member written from a class adds a trigger that the
  // simulator evaluates at every time step.
  int unsigned core_period_ps[MaxEp];
  int unsigned core_phase_ps[MaxEp];
  int unsigned core_grid_ps = 1;
  bit core_clk_run[MaxEp];
  bit fault_en[MaxEp];
  int unsigned fault_chain[MaxEp];
  int unsigned fault_flop[MaxEp];
  bit fault_value[MaxEp];

  // Scan-out noise by scan pulse number, on bits that the pattern masks, written by the reference
  // model and read by the tile models
  bit [15:0] noise_bits[MaxEp][int unsigned];

  // Network resets so far, and a NET_SRST on its way through the TAP, for the clock controller
  // models, which accept a capture request cut off by a network reset
  int unsigned net_resets;
  bit net_reset_pending;

  // RLSHIFT packets that have left the run-length decoder, the last one's header, and the body
  // words that it has put out so far. ctm_tb_rl_probe counts them through rl_probe_word.
  int unsigned rl_packets;
  bit [31:0] rl_header;
  int unsigned rl_body_words;

  function automatic void rl_probe_word(bit header, bit [31:0] word);
    if (header) begin
      rl_packets++;
      rl_header = word;
      rl_body_words = 0;
    end else begin
      rl_body_words++;
    end
  endfunction

  // Whether the tester port holds words that the framer has not yet taken, set by
  // ctm_tb_ingress_probe at every network clock of the pin-fed build
  bit ingress_probed;
  bit ingress_holding;

  function automatic void ingress_probe_state(bit holding);
    ingress_probed  = 1;
    ingress_holding = holding;
  endfunction

  // Scan pulses that the model orders ahead of each run of WRCK pulses, for the order monitor. A
  // hold stops the check while the model cannot tell which WRAP packets reach the pins.
  int unsigned wrap_scan_before[MaxEp][$];
  int unsigned wrap_wrck_count[MaxEp][$];
  bit wrap_order_hold[MaxEp];
  int unsigned wrap_order_epoch[MaxEp];

  // Scan runs that the program sends to each endpoint, in program order, for the scan-port stall
  // monitors. An unload run has the unload's cycle count as its length and pattern -1.
  typedef struct {
    int length;
    int divider;
    int pattern;
    bit unload;
  } scan_run_t;

  typedef struct {
    int endpoint;
    int pattern;
    int pulse;
    int gap;
    int divider;
  } scan_gap_t;

  localparam int unsigned ScanGapsKept = 4096;

  scan_run_t scan_runs[MaxEp][$];

  // What the monitors measured since the last scan_counts_clear: stalls and completed patterns
  // per endpoint, gaps off the divider's slots, runs that no program line announced, and the
  // first gaps with stalls. Set scan_gap_check to report each gap off the slots as an error.
  int unsigned scan_stalls[MaxEp];
  int unsigned scan_patterns[MaxEp];
  int unsigned scan_gap_errors[MaxEp];
  int unsigned scan_unplanned[MaxEp];
  scan_gap_t scan_gaps[$];
  bit scan_gap_check = 0;

  function automatic void scan_counts_clear();
    for (int e = 0; e < MaxEp; e++) begin
      scan_stalls[e] = 0;
      scan_patterns[e] = 0;
      scan_gap_errors[e] = 0;
      scan_unplanned[e] = 0;
    end
    scan_gaps.delete();
  endfunction

  function automatic void scan_gap_note(scan_gap_t gap);
    if (scan_gaps.size() < ScanGapsKept) scan_gaps.push_back(gap);
  endfunction

  `include "ctm_patterns.svh"
  `include "ctm_wrap_model.svh"
  `include "ctm_ref_model.svh"
  `include "ctm_rl_model.svh"
  `include "ctm_ate.svh"
  `include "ctm_env.svh"
endpackage
