// Scan-port stall monitor

module ctm_scan_stall_monitor #(
    parameter int unsigned ENDPOINT = 0
) (
    input logic core_clk_i,
    input logic scan_en_i,
    input logic scan_clk_i
);
  timeunit 1ps; timeprecision 1ps;

  ctm_env_pkg::scan_run_t current;
  bit                     pulse_seen;
  bit                     run_open;
  bit                     measured;
  int                     pulses;
  int                     gap;

  initial begin
    pulse_seen = 0;
    run_open   = 0;
    measured   = 0;
    pulses     = 0;
    gap        = 0;
  end

  // Take the next run of the program, or measure nothing when no program line announced one
  function automatic void open_run();
    run_open = 1;
    pulses   = 1;
    if (ctm_env_pkg::scan_runs[ENDPOINT].size() != 0) begin
      current  = ctm_env_pkg::scan_runs[ENDPOINT].pop_front();
      measured = !current.unload;
    end else begin
      current  = '{length: 0, divider: 1, pattern: -1, unload: 0};
      measured = 0;
      ctm_env_pkg::scan_unplanned[ENDPOINT]++;
    end
    if (current.divider < 1) current.divider = 1;
  endfunction

  // Count the empty slots between two pulses of one pattern
  function automatic void take_gap();
    int slots;
    pulses++;
    if (!measured) return;
    slots = gap / current.divider;
    if (gap % current.divider != 0) begin
      ctm_env_pkg::scan_gap_errors[ENDPOINT]++;
      if (ctm_env_pkg::scan_gap_check) begin
        $error("endpoint %0d, pattern %0d, pulse %0d: gap of %0d core cycles at divider %0d",
               ENDPOINT, current.pattern, pulses, gap, current.divider);
      end
    end
    if (slots > 1) begin
      ctm_env_pkg::scan_stalls[ENDPOINT] += slots - 1;
      ctm_env_pkg::scan_gap_note('{ENDPOINT, current.pattern, pulses, gap, current.divider});
    end
  endfunction

  // Note each scan pulse. It rises with a core clock edge.
  always @(posedge scan_clk_i) pulse_seen = 1;

  // Judge each core cycle at its falling edge, where the pulse and the scan enable of its rising
  // edge have settled whatever order the simulator ran them in. A run ends at its last pulse or
  // when scan enable falls.
  always @(negedge core_clk_i) begin
    gap++;
    if (pulse_seen) begin
      pulse_seen = 0;
      if (run_open) take_gap();
      else open_run();
      gap = 0;
      if (pulses == current.length) begin
        run_open = 0;
        if (measured) ctm_env_pkg::scan_patterns[ENDPOINT]++;
      end
    end else if (run_open && scan_en_i !== 1'b1) begin
      run_open = 0;
    end
  end
endmodule
