// Core wrapper and wrapped core model

typedef enum int {
  CoreNone,
  CoreLifo,
  CoreReg
} core_kind_e;

class ctm_wrap_model;
  core_kind_e core;
  int num_in;
  int num_out;
  int num_cell2;
  bit [63:0] safe_in;
  bit [63:0] safe_out;
  bit [63:0] safe_cell2;
  bit [63:0] func_in;
  bit [63:0] func_cell2;
  bit func_clock;

  // Wrapper registers, cleared by WRSTN
  bit [3:0] wir_shift;
  bit [3:0] wir;
  bit wby;
  bit [127:0] wbr;
  bit [127:0] wbr_known;
  bit [127:0] update;

  // Expected level of wrstn_o between operations
  bit wrstn;
  bit wrstn_known;

  // Core behind the wrapper
  bit [7:0] stack[LifoDepth];
  int pointer;
  bit [7:0] data_out;
  bit core_known;

  // WRAP packets still owed an answer
  int outstanding;
  int serial;

  function new(core_kind_e core);
    this.core = core;
    num_in = 0;
    num_out = 0;
    num_cell2 = 0;
    safe_in = 0;
    safe_out = 0;
    safe_cell2 = 0;
    func_in = 0;
    func_cell2 = 0;
    func_clock = 0;
    case (core)
      CoreLifo: begin
        num_in = LifoIn;
        num_out = LifoOut;
        num_cell2 = 1;
        safe_in = 64'(LifoSafeIn);
        safe_out = 64'(LifoSafeOut);
        func_in = 64'(LifoFuncIn);
      end
      CoreReg: begin
        num_in = RegIn;
        num_out = RegOut;
        num_cell2 = 1;
        safe_in = 64'(RegSafeIn);
        safe_out = 64'(RegSafeOut);
        func_in = 64'(RegFuncIn);
      end
      default: ;
    endcase
    reset_wrapper();
    reset_core();
    outstanding = 0;
    serial = 0;
  endfunction

  function ctm_wrap_model copy();
    ctm_wrap_model other;
    other = new(core);
    other.func_in = func_in;
    other.func_clock = func_clock;
    other.wir_shift = wir_shift;
    other.wir = wir;
    other.wby = wby;
    other.wbr = wbr;
    other.wbr_known = wbr_known;
    other.update = update;
    other.wrstn = wrstn;
    other.wrstn_known = wrstn_known;
    other.stack = stack;
    other.pointer = pointer;
    other.data_out = data_out;
    other.core_known = core_known;
    return other;
  endfunction

  // Take back the state saved before a packet that was answered domain-down instead
  function void restore(ctm_wrap_model saved);
    wir_shift = saved.wir_shift;
    wir = saved.wir;
    wby = saved.wby;
    wbr = saved.wbr;
    wbr_known = saved.wbr_known;
    update = saved.update;
    wrstn = saved.wrstn;
    wrstn_known = saved.wrstn_known;
    stack = saved.stack;
    pointer = saved.pointer;
    data_out = saved.data_out;
    core_known = saved.core_known;
  endfunction

  // Run a functional clock on the pin of two-bit cell 0. The LIFO then takes functional inputs that
  // keep it still, because the number of edges it sees in WS_BYPASS is not known.
  function void run_func_clock();
    func_clock = 1;
    if (core == CoreLifo) func_in = 64'(LifoFuncInStill);
  endfunction

  function int length();
    return num_in + num_out + 2 * num_cell2;
  endfunction

  function int primary(int k);
    return num_in + num_out + 2 * k;
  endfunction

  function void reset_wrapper();
    wir_shift = WsBypass;
    wir = WsBypass;
    wby = 0;
    wbr = 0;
    wbr_known = '1;
    update = 0;
    wrstn = 0;
    wrstn_known = 1;
    free_edges();
  endfunction

  function void reset_core();
    pointer = 0;
    data_out = 0;
    core_known = 1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Pins

  function bit boundary();
    return wir == WsExtest || wir == WsIntest;
  endfunction

  function bit bypass();
    return !(boundary() || wir == WsSafe || wir == WsClamp);
  endfunction

  function bit [63:0] core_out();
    case (core)
      CoreLifo: return 64'({pointer == 0, pointer == LifoDepth, data_out});
      CoreReg: return 64'(data_out);
      default: return 0;
    endcase
  endfunction

  function bit [63:0] core_in_pins();
    bit [63:0] pins;
    pins = 0;
    for (int i = 0; i < num_in; i++) begin
      pins[i] = bypass() ? func_in[i] : (wir == WsSafe ? safe_in[i] : update[i]);
    end
    return pins;
  endfunction

  function bit [63:0] func_out_pins();
    bit [63:0] pins;
    bit [63:0] outputs;
    pins = 0;
    outputs = core_out();
    for (int j = 0; j < num_out; j++) begin
      pins[j] = bypass() ? outputs[j] : (wir == WsSafe ? safe_out[j] : update[num_in+j]);
    end
    return pins;
  endfunction

  function bit [63:0] cell2_pins();
    bit [63:0] pins;
    pins = 0;
    for (int k = 0; k < num_cell2; k++) begin
      pins[k] = bypass() ? func_cell2[k] : (wir == WsSafe ? safe_cell2[k] : update[primary(k)]);
    end
    return pins;
  endfunction

  // Clock the core on a rising edge of its clock pin. Inputs that change with the edge make the
  // result a race, so the core state becomes unknown.
  function void core_edge(bit [63:0] in_before, bit [63:0] clock_before);
    bit [63:0] in_after;
    bit [63:0] clock_after;
    in_after = core_in_pins();
    clock_after = cell2_pins();
    if (core == CoreNone || num_cell2 == 0 || !(clock_after[0] && !clock_before[0])) return;
    if (in_after != in_before) begin
      core_known = 0;
      return;
    end
    case (core)
      CoreLifo: begin
        bit push;
        bit pop;
        push = in_after[8];
        pop  = in_after[9];
        if (push && !pop && pointer < LifoDepth) begin
          stack[pointer] = in_after[7:0];
          pointer++;
        end else if (pop && !push && pointer > 0) begin
          data_out = stack[pointer-1];
          pointer--;
        end
      end
      CoreReg: begin
        data_out = {in_after[6:0], in_after[7]} ^ RegMix;
        core_known = 1;
      end
      default: ;
    endcase
  endfunction

  // A running functional clock reaches the core an unknown number of times in WS_BYPASS and while
  // the pin switches, so the core state is lost unless its inputs keep it still.
  function void free_edges();
    bit [63:0] inputs;
    if (!func_clock) return;
    inputs = core_in_pins();
    if (core != CoreLifo || inputs[8] != inputs[9]) core_known = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Operations

  // Shift N bits in and return the bits that leave through WSO
  function void shift(bit select_wir, const ref bit data[$], ref bit out[$], ref bit known[$]);
    out.delete();
    known.delete();
    foreach (data[i]) begin
      known.push_back(1'b1);
      if (core == CoreNone) begin
        out.push_back(1'b0);
      end else if (select_wir) begin
        out.push_back(wir_shift[0]);
        wir_shift = {data[i], wir_shift[3:1]};
      end else if (boundary()) begin
        out.push_back(wbr[0]);
        known[i] = wbr_known[0];
        wbr = wbr >> 1;
        wbr_known = wbr_known >> 1;
        wbr[length()-1] = data[i];
        wbr_known[length()-1] = 1'b1;
      end else begin
        out.push_back(wby);
        wby = data[i];
      end
    end
  endfunction

  function void do_update(bit select_wir);
    bit [63:0] in_before;
    bit [63:0] clock_before;
    bit was_bypass;
    bit clock_known;
    in_before = core_in_pins();
    clock_before = cell2_pins();
    was_bypass = bypass();
    clock_known = 1;
    // Unlisted codes are held as WS_BYPASS
    if (select_wir) begin
      wir = wir_shift <= WsClamp ? wir_shift : WsBypass;
    end else if (boundary()) begin
      for (int i = 0; i < num_in + num_out; i++) update[i] = wbr[i];
      for (int k = 0; k < num_cell2; k++) update[primary(k)] = wbr[primary(k)];
      if (func_clock) clock_known = wbr_known[primary(0)];
    end
    core_edge(in_before, clock_before);

    // Lose the core on a captured clock level or a switch of a running clock
    if (!clock_known) core_known = 0;
    if (bypass() != was_bypass) free_edges();
  endfunction

  function void do_capture(bit select_wir);
    bit [63:0] outputs;
    if (select_wir) begin
      wir_shift = wir;
    end else if (boundary()) begin
      outputs = core_out();
      for (int i = 0; i < num_in; i++) wbr[i] = func_in[i];
      for (int j = 0; j < num_out; j++) begin
        wbr[num_in+j] = outputs[j];
        wbr_known[num_in+j] = core_known;
      end
      for (int k = 0; k < num_cell2; k++) wbr[primary(k)] = func_cell2[k];
      if (func_clock) wbr_known[primary(0)] = 0;
    end else begin
      wby = 0;
    end
  endfunction

  function void do_transfer();
    if (!boundary()) return;
    for (int k = 0; k < num_cell2; k++) begin
      bit held;
      held = wbr[primary(k)];
      wbr[primary(k)] = wbr[primary(k)+1];
      wbr[primary(k)+1] = held;
      held = wbr_known[primary(k)];
      wbr_known[primary(k)] = wbr_known[primary(k)+1];
      wbr_known[primary(k)+1] = held;
    end
  endfunction

  // Bits of the output cells in the WBR shift path
  function bit [63:0] output_field(bit [127:0] path);
    bit [63:0] field;
    field = 0;
    for (int j = 0; j < num_out; j++) field[j] = path[num_in+j];
    return field;
  endfunction
endclass
