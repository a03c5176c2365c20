// Model of the ASAP7 platform macro fakeregfile_128x64, written for simulation

module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  localparam int unsigned WORDS = 128;

  logic [63:0] mem[WORDS];

  // Write the masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // Read with one edge of latency, as the Liberty view's rclk to rdata_out arc gives. It sets no
  // value for an edge without ren_in or for a read of the word written on the same edge, so both
  // give unknown data here. The collision is seen only when both ports share one clock.
  always_ff @(posedge rclk) begin
    if (!ren_in) begin
      rdata_out <= 'x;
    end else if (wen_in && (waddr_in == raddr_in)) begin
      rdata_out <= 'x;
    end else begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
