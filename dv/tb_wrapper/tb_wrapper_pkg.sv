// Core wrapper testbench model

package tb_wrapper_pkg;

  localparam int unsigned MAX_PINS = 64;
  localparam bit [3:0] CODE_BYPASS = 4'h0;
  localparam bit [3:0] CODE_EXTEST = 4'h1;
  localparam bit [3:0] CODE_INTEST = 4'h2;
  localparam bit [3:0] CODE_SAFE = 4'h3;
  localparam bit [3:0] CODE_CLAMP = 4'h4;

  typedef bit [MAX_PINS-1:0] pins_t;

  // Serial control values for one WRCK edge
  typedef struct packed {
    bit select_wir;
    bit shift;
    bit capture;
    bit update;
    bit transfer;
    bit wsi;
  } wsc_t;

  localparam wsc_t WSC_IDLE = '0;

  // Instruction that the update stage holds for a shifted code
  function automatic bit [3:0] decode(input bit [3:0] code);
    return (code >= CODE_EXTEST && code <= CODE_CLAMP) ? code : CODE_BYPASS;
  endfunction

  function automatic bit selects_wbr(input bit [3:0] code);
    return code == CODE_EXTEST || code == CODE_INTEST;
  endfunction

  // Functional clock edges that a clock pin may take to reach the functional path
  localparam int unsigned OPEN_RISES = 5;

  // Wrapper behaviour as the interface specification gives it
  class wrapper_model;
    int unsigned num_in;
    int unsigned num_out;
    int unsigned num_cell2;
    int unsigned wbr_len;
    int unsigned num_cells;
    pins_t safe_in;
    pins_t safe_out;
    pins_t safe_cell2;
    pins_t clock_cell2;
    int unsigned stop_pulses;

    // Clock pin switch in progress
    bit closing;
    int unsigned closing_pulses;
    bit opening;
    int unsigned opening_rises;

    bit [3:0] wir_shift;
    bit [3:0] instr;
    bit bypass;
    bit wbr[];
    bit update[];

    function new(input int unsigned num_in, input int unsigned num_out,
                 input int unsigned num_cell2, input pins_t safe_in, input pins_t safe_out,
                 input pins_t safe_cell2);
      this.num_in = num_in;
      this.num_out = num_out;
      this.num_cell2 = num_cell2;
      this.safe_in = safe_in;
      this.safe_out = safe_out;
      this.safe_cell2 = safe_cell2;
      wbr_len = num_in + num_out + 2 * num_cell2;
      num_cells = num_in + num_out + num_cell2;
      wbr = new[wbr_len];
      update = new[num_cells];
      clock_cell2 = '0;
      stop_pulses = 0;
      reset();
    endfunction

    // Mark two-bit cells that sit on clock pins
    function void set_clock_pins(input pins_t pins, input int unsigned stop);
      clock_cell2 = pins;
      stop_pulses = stop;
    endfunction

    // A clock pin may stay low until the functional clock's first rising edge after a reset
    function void reset();
      wir_shift = CODE_BYPASS;
      instr = CODE_BYPASS;
      bypass = 1'b0;
      foreach (wbr[i]) wbr[i] = 1'b0;
      foreach (update[i]) update[i] = 1'b0;
      closing = 1'b0;
      closing_pulses = 0;
      opening = 1'b1;
      opening_rises = OPEN_RISES - 1;
    endfunction

    // Count a rising edge of the functional clock on the clock pins
    function void func_rise();
      if (opening) begin
        opening_rises++;
        if (opening_rises >= OPEN_RISES) opening = 1'b0;
      end
    endfunction

    function int unsigned primary(input int unsigned k);
      return num_in + num_out + 2 * k;
    endfunction

    function bit wso(input bit select_wir);
      if (select_wir) return wir_shift[0];
      if (selects_wbr(instr)) return wbr[0];
      return bypass;
    endfunction

    // Apply one rising WRCK edge
    function void clock(input wsc_t c, input pins_t func_in, input pins_t core_out,
                        input pins_t func_cell2);
      bit [3:0] wir_next = wir_shift;
      bit [3:0] instr_next = instr;
      bit bypass_next = bypass;
      bit wbr_next[];

      wbr_next = wbr;

      if (c.select_wir) begin
        if (c.shift) begin
          wir_next = {c.wsi, wir_shift[3:1]};
        end else begin
          if (c.capture) wir_next = instr;
          if (c.update) instr_next = decode(wir_shift);
        end
      end else if (selects_wbr(instr)) begin
        if (c.shift) begin
          for (int unsigned i = 0; i + 1 < wbr_len; i++) wbr_next[i] = wbr[i+1];
          wbr_next[wbr_len-1] = c.wsi;
        end else begin
          if (c.capture) begin
            for (int unsigned i = 0; i < num_in; i++) wbr_next[i] = func_in[i];
            for (int unsigned j = 0; j < num_out; j++) wbr_next[num_in+j] = core_out[j];
            for (int unsigned k = 0; k < num_cell2; k++) wbr_next[primary(k)] = func_cell2[k];
          end else if (c.transfer) begin
            for (int unsigned k = 0; k < num_cell2; k++) begin
              wbr_next[primary(k)]   = wbr[primary(k)+1];
              wbr_next[primary(k)+1] = wbr[primary(k)];
            end
          end
          if (c.update) begin
            for (int unsigned i = 0; i < num_in + num_out; i++) update[i] = wbr[i];
            for (int unsigned k = 0; k < num_cell2; k++) begin
              update[num_in+num_out+k] = wbr[primary(k)];
            end
          end
        end
      end else begin
        if (c.shift) bypass_next = c.wsi;
        else if (c.capture) bypass_next = 1'b0;
      end

      // Follow the clock pin switch
      if (instr == CODE_BYPASS && instr_next != CODE_BYPASS) begin
        closing = 1'b1;
        closing_pulses = 0;
        opening = 1'b0;
      end else if (instr != CODE_BYPASS && instr_next == CODE_BYPASS) begin
        closing = 1'b0;
        opening = 1'b1;
        opening_rises = 0;
      end else if (closing && !c.select_wir && !c.update) begin
        closing_pulses++;
        if (closing_pulses >= stop_pulses) closing = 1'b0;
      end

      wir_shift = wir_next;
      instr = instr_next;
      bypass = bypass_next;
      wbr = wbr_next;
    endfunction

    // Cell outputs for the present functional inputs
    function bit cell_out(input int unsigned index, input bit functional, input bit safe);
      if (instr == CODE_BYPASS) return functional;
      if (instr == CODE_SAFE) return safe;
      return update[index];
    endfunction

    function pins_t core_in(input pins_t func_in);
      pins_t value = '0;
      for (int unsigned i = 0; i < num_in; i++) value[i] = cell_out(i, func_in[i], safe_in[i]);
      return value;
    endfunction

    function pins_t func_out(input pins_t core_out);
      pins_t value = '0;
      for (int unsigned j = 0; j < num_out; j++) begin
        value[j] = cell_out(num_in + j, core_out[j], safe_out[j]);
      end
      return value;
    endfunction

    function pins_t core_cell2(input pins_t func_cell2);
      pins_t value = '0;
      for (int unsigned k = 0; k < num_cell2; k++) begin
        value[k] = cell_out(num_in + num_out + k, func_cell2[k], safe_cell2[k]);
      end
      return value;
    endfunction

    // Two-bit cell outputs, allowing each clock pin the values it may show while it switches
    function bit cell2_matches(input pins_t seen, input pins_t func_cell2);
      pins_t expected = core_cell2(func_cell2);
      for (int unsigned k = 0; k < num_cell2; k++) begin
        if (seen[k] == expected[k]) continue;
        if (!clock_cell2[k]) return 1'b0;
        if (instr == CODE_BYPASS && !(opening && seen[k] == 1'b0)) return 1'b0;
        if (instr != CODE_BYPASS && !(closing && (seen[k] == 1'b0 || seen[k] == func_cell2[k]))) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction
  endclass

endpackage
