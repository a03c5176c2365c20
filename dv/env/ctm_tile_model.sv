// Tile scan chain model

module ctm_tile_model #(
    parameter int unsigned ID     = 0,
    parameter int unsigned CHAINS = 16,
    parameter int unsigned LENGTH = 4
) (
    input  logic               check_i,
    input  logic               scan_en_i,
    input  logic               scan_clk_i,
    input  logic        [15:0] scan_in_i,
    output logic        [15:0] scan_out_o,
    input  logic               cc_req_i,
    input  logic               capture_i,
    input  logic               capture_last_i,
    output int unsigned        pulses_o,
    output int unsigned        captures_o,
    output int unsigned        errors_o
);
  timeunit 1ps; timeprecision 1ps;

  logic [CHAINS-1:0][LENGTH-1:0] chain_q;
  logic [CHAINS-1:0][LENGTH-1:0] next;
  logic [CHAINS-1:0] noise_q;
  logic [15:0] logic_a;
  logic [15:0] logic_b;
  wire [15:0] logic_y;

  initial begin
    pulses_o   = 0;
    captures_o = 0;
    errors_o   = 0;
    noise_q    = '0;
  end

  // Gate-level capture logic mapped by Yosys
  ctm_tile_logic u_logic (
      .a(logic_a),
      .b(logic_b),
      .y(logic_y)
  );

  // Scan out the last flop of every chain, with the noise that the model puts on masked bits
  for (genvar c = 0; c < 16; c++) begin : g_out
    if (c < CHAINS) begin : g_used
      assign scan_out_o[c] = chain_q[c][LENGTH-1] ^ noise_q[c];
    end else begin : g_unused
      assign scan_out_o[c] = 1'b0;
    end
  end

  // Shift on each gated pulse, ignoring the random start-up state before the power-on reset
  always @(posedge scan_clk_i) begin
    if (check_i) begin
      if (scan_en_i !== 1'b1) $error("tile %m: scan pulse with scan enable low");
      if (cc_req_i === 1'b1) $error("tile %m: scan pulse during a launch");
      errors_o <= errors_o + 32'(scan_en_i !== 1'b1) + 32'(cc_req_i === 1'b1);
      for (int c = 0; c < CHAINS; c++) chain_q[c] <= LENGTH'({chain_q[c], scan_in_i[c]});
      pulses_o <= pulses_o + 1;
      noise_q  <= CHAINS'(next_noise(pulses_o));
    end
  end

  // Take the noise of the pulse after pulse NUMBER, which the model wrote when it sliced that
  // cycle, long before the pulse
  function automatic logic [15:0] next_noise(int unsigned number);
    logic [15:0] value;
    value = '0;
    if (ctm_env_pkg::noise_bits[ID].exists(number)) ctm_env_pkg::noise_bits[ID].delete(number);
    if (ctm_env_pkg::noise_bits[ID].exists(number + 1)) value = ctm_env_pkg::noise_bits[ID][number+1];
    return value;
  endfunction

  // Evaluate the next state one cell position at a time through the single netlist copy. The
  // netlist inputs are loaded by a plain clocked process from a local strobe, because logic fed
  // straight from a delayed process is re-evaluated at every time step of the whole simulation.
  logic        eval_strobe;
  logic        apply_strobe;
  int unsigned eval_position;
  bit          apply_last;

  initial begin
    eval_strobe  = 1'b0;
    apply_strobe = 1'b0;
  end

  always @(eval_strobe) begin
    for (int c = 0; c < 16; c++) begin
      logic_a[c] <= c < CHAINS ? chain_q[c%CHAINS][eval_position] : 1'b0;
      logic_b[c] <= c < CHAINS ? chain_q[c%CHAINS][(eval_position+1)%LENGTH] : 1'b0;
    end
  end

  always @(posedge apply_strobe) begin
    chain_q <= next;
    if (apply_last) captures_o <= captures_o + 1;
  end

  // Run the evaluation as a plain process, since it waits between cell positions
  initial
    forever begin
      @(posedge capture_i);
      apply_last = capture_last_i;
      for (int f = 0; f < LENGTH; f++) begin
        eval_position = f;
        eval_strobe   = ~eval_strobe;
        #1;
        for (int c = 0; c < CHAINS; c++) next[c][f] = logic_y[c];
      end
      if (apply_last && ctm_env_pkg::fault_en[ID] && ctm_env_pkg::fault_chain[ID] < CHAINS &&
        ctm_env_pkg::fault_flop[ID] < LENGTH) begin
        next[ctm_env_pkg::fault_chain[ID]][ctm_env_pkg::fault_flop[ID]] = ctm_env_pkg::fault_value[ID];
      end
      apply_strobe = 1'b1;
      #1;
      apply_strobe = 1'b0;
    end
endmodule
