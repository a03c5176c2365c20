// WRAP packets right behind shift data

module tb_top_wrap_behind;
  timeunit 1ps; timeprecision 1ps;
  import ctm_env_pkg::*;

  localparam int unsigned Branches = 4;
  localparam int unsigned Hops = 2;
  localparam int unsigned NumEp = Branches * Hops;

  localparam logic [135:0][4:0] Chains = '{default: 5'd16};
  localparam logic [135:0][11:0] Lengths = '{default: 12'd20};

  ctm_tb_if tbif ();

  ctm_tb_harness #(
      .NUM_BRANCHES(Branches),
      .HOPS        (Hops),
      .EP_CHAINS   (Chains),
      .EP_LENGTH   (Lengths),
      .WRAPPERS    (1'b1)
  ) u_harness (
      .tbif(tbif)
  );

  // Count the runs of WRCK pulses that the order monitors took from the model
  int unsigned order_runs[NumEp];

  initial begin
    int unsigned size_seen[NumEp];
    for (int e = 0; e < NumEp; e++) begin
      order_runs[e] = 0;
      size_seen[e]  = 0;
    end
    forever begin
      #1ns;
      for (int e = 0; e < NumEp; e++) begin
        int unsigned size;
        size = wrap_scan_before[e].size();
        if (size + 1 == size_seen[e]) order_runs[e]++;
        size_seen[e] = size;
      end
    end
  end

  initial begin
    ctm_env_cfg cfg;
    ctm_env env;
    string program_file;
    cfg = new("tb_top_wrap_behind", Branches, Hops);
    cfg.wrappers = 1;
    cfg.watchdog_cycles = 600000;
    cfg.set_layout(Chains, Lengths);

    // Run the tiles at 600 MHz and the wrapped cores of the last hop at 600, 400, 300 and 200 MHz
    for (int e = 0; e < NumEp; e++) cfg.core_period_ns[e] = 1.667;
    cfg.core_period_ns[NumEp-3] = 2.5;
    cfg.core_period_ns[NumEp-2] = 3.333;
    cfg.core_period_ns[NumEp-1] = 5.0;

    env = new(tbif, cfg);
    env.start();
    env.power_on();
    program_file = "wrap_behind.tam";
    void'($value$plusargs("program=%s", program_file));
    env.run_file(program_file);
    env.wait_idle();

    // Check that every endpoint of the last hop had its WRCK runs ordered against the scan pulses
    for (int e = NumEp - Branches; e < NumEp; e++) begin
      env.say($sformatf("endpoint %0d: %0d WRCK runs checked in order", e, order_runs[e]));
      env.check(order_runs[e] >= 4, $sformatf("order checked at endpoint %0d", e));
    end
    env.end_test();
  end
endmodule
