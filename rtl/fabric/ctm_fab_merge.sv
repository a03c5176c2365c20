// Packet-atomic round-robin merge

`include "ctm_assert.svh"

module ctm_fab_merge
  import ctm_pkg::*;
#(
    parameter  int unsigned INPUTS  = 2,
    localparam int unsigned INDEX_W = (INPUTS > 1) ? $clog2(INPUTS) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [INPUTS-1:0] valid_i,
    input  rsp_t [INPUTS-1:0] rsp_i,
    output logic [INPUTS-1:0] ready_o,
    output logic              valid_o,
    output rsp_t              rsp_o,
    input  logic              ready_i
);

  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(INPUTS - 1);

  logic               locked_q;
  logic [INDEX_W-1:0] owner_q;
  logic [INDEX_W-1:0] first_q;
  logic [ INPUTS-1:0] above_first;
  logic [INDEX_W-1:0] pick;
  logic [INDEX_W-1:0] grant;
  logic               fire;

  function automatic logic [INDEX_W-1:0] lowest_set(input logic [INPUTS-1:0] request);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int i = INPUTS - 1; i >= 0; i--) begin
      if (request[i]) begin
        index = INDEX_W'(i);
      end
    end
    return index;
  endfunction

  // Pick the first requester at or after the round-robin pointer
  always_comb begin
    for (int i = 0; i < INPUTS; i++) begin
      above_first[i] = valid_i[i] && (INDEX_W'(i) >= first_q);
    end
    pick = (above_first != '0) ? lowest_set(above_first) : lowest_set(valid_i);
  end

  // Stay with the owner until its last beat
  assign grant = locked_q ? owner_q : pick;
  assign valid_o = locked_q ? valid_i[owner_q] : (valid_i != '0);
  assign rsp_o = rsp_i[grant];
  assign fire = valid_o && ready_i;

  always_comb begin
    for (int i = 0; i < INPUTS; i++) begin
      ready_o[i] = ready_i && (grant == INDEX_W'(i));
    end
  end

  // Advance the pointer past the source of each finished packet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      owner_q  <= '0;
      first_q  <= '0;
    end else if (fire) begin
      locked_q <= !rsp_o.last;
      owner_q  <= grant;
      if (rsp_o.last) begin
        first_q <= (grant == LAST_INDEX) ? '0 : grant + INDEX_W'(1);
      end
    end
  end

  // Checks
  `CTM_ASSERT(owner_in_range, clk_i, rst_ni, int'(owner_q) < INPUTS)
  `CTM_ASSERT(pointer_in_range, clk_i, rst_ni, int'(first_q) < INPUTS)
  `CTM_ASSERT(packet_atomic, clk_i, rst_ni, locked_q |-> (ready_o & ~(INPUTS'(1) << owner_q)) == '0)
  `CTM_ASSERT(one_grant, clk_i, rst_ni, $onehot0(ready_o))
  `CTM_ASSERT(fire_is_granted, clk_i, rst_ni, fire |-> valid_i[grant] && ready_o[grant])

endmodule
