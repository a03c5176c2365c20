// Top-level testbench interface

interface ctm_tb_if;
  localparam int unsigned MaxEp = 136;

  // JTAG
  logic                               tck;
  logic                               trst_n = 1'b1;
  logic                               tms;
  logic                               tdi;
  logic                               tdo;
  logic                               tdo_en;
  bit                                 tck_run;

  // Tester port
  logic                               tp_clk;
  logic                               tp_rst_n = 1'b1;
  logic                               tp_valid;
  logic        [     63:0]            tp_data;
  logic                               tp_stop;
  logic                               tp_out_valid;
  logic        [     63:0]            tp_out_data;
  bit                                 tp_clk_run;

  // Network clock and reset
  logic                               net_clk;
  logic                               net_rst_n = 1'b1;

  // Core clocks and resets
  logic        [MaxEp-1:0]            core_rst_n = '1;
  logic        [MaxEp-1:0]            core_clk;

  // Observed endpoint ports
  logic        [MaxEp-1:0]            scan_en;
  logic        [MaxEp-1:0][3:0][15:0] common;
  logic        [MaxEp-1:0]            wrstn;
  logic        [MaxEp-1:0]            wrap_any;
  int unsigned                        shift_pulses     [MaxEp];
  int unsigned                        captures         [MaxEp];
  int unsigned                        model_errors     [MaxEp];
  int unsigned                        captures_at_ctl  [MaxEp];
  int unsigned                        pulses_at_ctl    [MaxEp];
  int unsigned                        wrap_errors      [MaxEp];
  int unsigned                        wrap_held        [MaxEp];
  bit                                 assertions_on;
endinterface
