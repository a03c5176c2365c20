// APB4 requester

class ctm_apb_driver;
  virtual ctm_host_if vif;
  int unsigned state;
  int idle_max;
  int transfers;
  int errors;
  bit interrupted;

  function new(virtual ctm_host_if vif, int unsigned seed);
    this.vif = vif;
    state = seed == 0 ? 32'h1F12_3BB5 : seed;
    idle_max = 2;
    transfers = 0;
    errors = 0;
  endfunction

  function int unsigned random(int unsigned limit);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return limit == 0 ? 0 : state % limit;
  endfunction

  // Bus idle, driven at time zero and after every reset
  function void idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endfunction

  // One transfer: setup phase, then access phase until PREADY
  task transfer(bit write, bit [31:0] address, bit [31:0] wdata, bit [3:0] strobe,
                output bit [31:0] rdata, output bit error);
    repeat (random(idle_max + 1)) @(posedge vif.clk);
    while (vif.rst_n !== 1'b1) @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= address[$bits(vif.paddr)-1:0];
    vif.pwdata <= write ? wdata : 32'(random(32'hFFFF_FFFF));
    vif.pstrb <= write ? strobe : 4'h0;
    vif.pprot <= 3'b010;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    interrupted = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        interrupted = 1;
        break;
      end
      if (vif.pready === 1'b1) break;
    end
    rdata = vif.prdata;
    error = vif.pslverr === 1'b1;
    transfers++;
    if (error) errors++;
    idle();
  endtask

  task write(bit [31:0] address, bit [31:0] data, output bit error, input bit [3:0] strobe = 4'hF);
    bit [31:0] unused;
    transfer(1'b1, address, data, strobe, unused, error);
  endtask

  task read(bit [31:0] address, output bit [31:0] data, output bit error);
    transfer(1'b0, address, 32'h0, 4'h0, data, error);
  endtask
endclass
