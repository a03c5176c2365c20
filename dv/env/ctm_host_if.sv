// Host bus: APB4 with protocol checks, interrupt and AXI reset

`include "ctm_assert.svh"

interface ctm_host_if #(
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned MAX_WAIT = 16,
    parameter int unsigned EXACT_WAIT = 1
) (
    input logic clk,
    input logic rst_n
);
  timeunit 1ps; timeprecision 1ps;

  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic        [ADDR_W-1:0] paddr;
  logic        [      31:0] pwdata;
  logic        [       3:0] pstrb;
  logic        [       2:0] pprot;
  logic        [      31:0] prdata;
  logic                     pready;
  logic                     pslverr;
  logic                     irq;
  logic                     axi_rst_n = 1'b1;
  bit                       net_srst;
  bit                       check;

  // Words taken by the framer, counted by the harness
  longint unsigned          framer_words;

  // Wait states of the transfer in its access phase
  int unsigned              waits;

  // Cycles since reset, since the block leaves reset two edges after the pin
  int unsigned              settled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 0;
    else if (settled < 8) settled <= settled + 1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) waits <= 0;
    else if (psel && penable && !pready) waits <= waits + 1;
    else waits <= 0;
  end

  // Requester side: setup, then access, with the request held until PREADY
  `CTM_ASSERT(ApbKnown_A, clk, rst_n && check, !$isunknown({psel, penable}))
  `CTM_ASSERT(ApbEnableInSel_A, clk, rst_n && check, penable |-> psel)
  `CTM_ASSERT(ApbSetupToAccess_A, clk, rst_n && check, psel && !penable |=> psel && penable)
  `CTM_ASSERT(ApbSetupStable_A, clk, rst_n && check, psel && !penable |=> $stable
                                                     ({paddr, pwrite, pwdata, pstrb, pprot}))
  `CTM_ASSERT(ApbAccessStable_A, clk, rst_n && check,
              psel && penable && !pready |=> psel && penable && $stable
              ({paddr, pwrite, pwdata, pstrb, pprot}))
  `CTM_ASSERT(ApbReadStrobe_A, clk, rst_n && check, psel && !pwrite |-> pstrb == '0)
  `CTM_ASSERT(ApbEnableDrops_A, clk, rst_n && check, psel && penable && pready |=> !penable)

  // Completer side: known answers within MAX_WAIT wait states
  `CTM_ASSERT(ApbReadyKnown_A, clk, rst_n && check, psel && penable |-> !$isunknown({pready}))
  `CTM_ASSERT(ApbErrorKnown_A, clk, rst_n && check, psel && penable && pready |-> !$isunknown
                                                    (pslverr))
  `CTM_ASSERT(ApbReadDataKnown_A, clk, rst_n && check,
              psel && penable && pready && !pwrite && !pslverr |-> !$isunknown(prdata))
  `CTM_ASSERT(ApbWaitBound_A, clk, rst_n && check, waits <= MAX_WAIT)
  `CTM_ASSERT(ApbWaitExact_A, clk, rst_n && check,
              psel && penable && settled >= 8 |-> pready == (waits == EXACT_WAIT))
  `CTM_ASSERT(ApbIdleData_A, clk, rst_n && check,
              !(psel && penable && pready && !pwrite) |-> prdata == '0)
  `CTM_ASSERT(ApbIrqKnown_A, clk, rst_n && check, !$isunknown(irq))
endinterface
