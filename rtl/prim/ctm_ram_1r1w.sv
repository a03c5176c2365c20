// One-read one-write RAM

`include "ctm_assert.svh"

// The ASAP7 build always takes the macros
`ifdef CTM_ASAP7
`ifndef CTM_RAM_MACROS
`define CTM_RAM_MACROS
`endif
`endif

module ctm_ram_1r1w #(
    parameter  int unsigned WIDTH  = 128,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] write_addr_i,
    input  logic [ WIDTH-1:0] write_data_i,
    input  logic              read_i,
    input  logic [ADDR_W-1:0] read_addr_i,
    output logic [ WIDTH-1:0] read_data_o
);

  localparam int unsigned FLOP_LIMIT = 4096;
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam bit FITS_MACROS = (DEPTH % MACRO_DEPTH == 0) && (WIDTH % MACRO_WIDTH == 0);

`ifdef CTM_RAM_MACROS
  localparam bit MACROS_ON = 1'b1;
`else
  localparam bit MACROS_ON = 1'b0;
`endif
  localparam bit USE_MACROS = MACROS_ON && (WIDTH * DEPTH > FLOP_LIMIT);

  if (!USE_MACROS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    // Write port
    always_ff @(posedge clk_i) begin
      if (write_i) begin
        mem_q[write_addr_i] <= write_data_i;
      end
    end

    // Registered read port, old data on a same-address collision
    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_data_o <= mem_q[read_addr_i];
      end
    end

  end else if (FITS_MACROS) begin : g_macros
    localparam int unsigned BANKS = DEPTH / MACRO_DEPTH;
    localparam int unsigned LANES = WIDTH / MACRO_WIDTH;
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

    logic [BANK_W-1:0]            write_bank;
    logic [BANK_W-1:0]            read_bank;
    logic [BANK_W-1:0]            read_bank_q;
    logic                         read_done_q;
    logic [ BANKS-1:0][WIDTH-1:0] bank_data;
    logic [ WIDTH-1:0]            held_q;

    // Select the bank from the address bits above the macro
    assign write_bank = BANK_W'(write_addr_i >> MACRO_ADDR_W);
    assign read_bank  = BANK_W'(read_addr_i >> MACRO_ADDR_W);

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        fakeregfile_128x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (write_i && (write_bank == BANK_W'(bank))),
            .waddr_in (write_addr_i[MACRO_ADDR_W-1:0]),
            .wdata_in (write_data_i[lane*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (read_i && (read_bank == BANK_W'(bank))),
            .raddr_in (read_addr_i[MACRO_ADDR_W-1:0]),
            .rdata_out(bank_data[bank][lane*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // The macro output is valid only in the cycle after its read, so the wrapper holds it until
    // the next read, as the flop array does. read_done_q needs no reset because it follows read_i
    // every cycle.
    always_ff @(posedge clk_i) begin
      read_done_q <= read_i;
      if (read_i) begin
        read_bank_q <= read_bank;
      end
      if (read_done_q) begin
        held_q <= bank_data[read_bank_q];
      end
    end

    assign read_data_o = read_done_q ? bank_data[read_bank_q] : held_q;

  end else begin : g_no_shape
    $fatal(
        1,
        "ctm_ram_1r1w: %0d x %0d bits is over the flop limit and does not tile the macros",
        DEPTH,
        WIDTH
    );
  end

  // Checks
`ifndef SYNTHESIS
  // Model the rows that have been written and the data due from the last read
  // The RAM has no reset, so the written flags are two-state and start clear in the model alone.
  logic [WIDTH-1:0] model_q[DEPTH];
  bit [DEPTH-1:0] written_q;
  logic [WIDTH-1:0] expected_q;
  bit expected_valid_q;

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      expected_q <= model_q[read_addr_i];
      expected_valid_q <= written_q[read_addr_i];
    end
    if (write_i) begin
      model_q[write_addr_i]   <= write_data_i;
      written_q[write_addr_i] <= 1'b1;
    end
  end
`endif

  // A read of a written row returns the data last written before it, held until the next read
  `CTM_ASSERT_ASYNC(read_returns_written, clk_i, expected_valid_q |-> read_data_o == expected_q)

endmodule
