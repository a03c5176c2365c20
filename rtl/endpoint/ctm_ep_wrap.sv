// Endpoint wrapper controller

`include "ctm_assert.svh"

module ctm_ep_wrap
  import ctm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_mode_i,
    input logic flush_i,

    // Wrapper commands from the dispatcher
    input  logic cmd_valid_i,
    input  cmd_t cmd_i,
    output logic cmd_ready_o,
    output logic busy_o,

    // WRAP_DATA chunks
    output logic rsp_valid_o,
    output rsp_t rsp_o,
    input  logic rsp_ready_i,

    // Wrapper serial control
    output logic wrck_enable_o,
    output logic wrck_o,
    output logic wrstn_o,
    output logic select_wir_o,
    output logic shift_wr_o,
    output logic capture_wr_o,
    output logic update_wr_o,
    output logic transfer_dr_o,
    output logic wsi_o,
    input  logic wso_i
);

  localparam int unsigned CHUNK_WORDS = 5;
  localparam int unsigned WORD_DEPTH = 8;
  localparam int unsigned WORD_PTR_W = $clog2(WORD_DEPTH);
  localparam int unsigned WORD_COUNT_W = WORD_PTR_W + 1;
  localparam int unsigned BIT_IDX_W = 5;
  localparam int unsigned GAP_W = 8;

  typedef enum logic [2:0] {
    OP_IDLE,
    OP_HOLD,
    OP_WAKE,
    OP_DRIVE,
    OP_PULSE,
    OP_CLOSE
  } op_state_e;

  typedef enum logic [1:0] {
    CHUNK_IDLE,
    CHUNK_HEADER,
    CHUNK_DATA
  } chunk_state_e;

  typedef struct packed {
    logic select_wir;
    logic shift_wr;
    logic capture_wr;
    logic update_wr;
    logic transfer_dr;
  } control_t;

  // Operation state
  op_state_e                        state_q;
  logic                             open_q;
  logic                             packet_end_q;
  logic                             shifting_q;
  control_t                         op_control_q;
  logic          [            15:0] bits_left_q;
  logic          [   BIT_IDX_W-1:0] bit_idx_q;
  logic          [       GAP_W-1:0] limit_q;
  logic          [       GAP_W-1:0] gap_q;
  word_t                            data_q;
  word_t                            out_acc_q;

  // Pins
  logic                             wrck_en_q;
  logic                             wrstn_q;
  control_t                         control_q;
  logic                             wsi_q;
  logic                             gate_enable;

  // Returned words and chunks
  word_t         [  WORD_DEPTH-1:0] words_q;
  logic          [  WORD_PTR_W-1:0] word_write_ptr_q;
  logic          [  WORD_PTR_W-1:0] word_read_ptr_q;
  logic          [WORD_COUNT_W-1:0] word_count_q;
  chunk_state_e                     chunk_state_q;
  logic                             chunk_final_q;
  logic          [             2:0] chunk_left_q;
  core_rsp_hdr_t                    chunk_header;
  logic                             word_read;
  logic                             final_done;

  // Decode
  cmd_wrap_t                        wrap_arg;
  cmd_wdata_t                       wdata_arg;
  wrap_op_e                         op_code;
  logic                             is_wrap;
  logic                             is_wdata;
  logic                             accept_op;
  logic                             need_word;
  logic                             word_ok;
  logic                             room_ok;
  logic                             drive;
  logic                             take_word;
  word_t                            next_data;
  logic                             pulse;
  logic                             word_done;
  word_t                            out_word;
  logic                             op_done;
  control_t                         new_control;
  logic          [            15:0] new_bits;
  logic                             new_shifting;
  logic                             new_pulses;
  logic          [       GAP_W-1:0] new_limit;
  logic                             unused_fields;

  assign wrap_arg = cmd_wrap_t'(cmd_i.arg[CMD_WRAP_W-1:0]);
  assign wdata_arg = cmd_wdata_t'(cmd_i.arg[CMD_WDATA_W-1:0]);
  assign op_code = wrap_op_e'(wrap_arg.op);
  assign is_wrap = cmd_valid_i && (cmd_i.cmd == CMD_WRAP);
  assign is_wdata = cmd_valid_i && (cmd_i.cmd == CMD_WDATA);
  assign unused_fields = ^{cmd_i.commit, cmd_i.arg[CMD_ARG_W-1:CMD_WDATA_W]};

  // Decode a new operation
  always_comb begin
    new_control  = '0;
    new_bits     = 16'd1;
    new_shifting = 1'b0;
    new_pulses   = 1'b1;
    case (op_code)
      WOP_WIR: begin
        new_control.select_wir = 1'b1;
        new_control.shift_wr   = 1'b1;
        new_bits               = wrap_arg.bits;
        new_shifting           = 1'b1;
        new_pulses             = wrap_arg.bits != '0;
      end
      WOP_WDR: begin
        new_control.shift_wr = 1'b1;
        new_bits             = wrap_arg.bits;
        new_shifting         = 1'b1;
        new_pulses           = wrap_arg.bits != '0;
      end
      WOP_UPDATE: begin
        new_control.select_wir = wrap_arg.wir_select;
        new_control.update_wr  = 1'b1;
      end
      WOP_CAPTURE: begin
        new_control.select_wir = wrap_arg.wir_select;
        new_control.capture_wr = 1'b1;
      end
      WOP_TRANSFER: new_control.transfer_dr = 1'b1;
      WOP_RESET: new_pulses = 1'b0;
      default: new_pulses = 1'b0;
    endcase

    // Space pulses max(divider, 2) cycles apart, counted from the edge after a pulse
    new_limit = (wrap_arg.divider <= GAP_W'(2)) ? GAP_W'(1) : wrap_arg.divider - GAP_W'(1);
  end

  // Take a data word at each word boundary, or shift zeros past the end of the packet
  assign need_word = shifting_q && (bit_idx_q == '0);
  assign word_ok = !need_word || packet_end_q || is_wdata;
  assign room_ok = !shifting_q || (word_count_q < WORD_COUNT_W'(WORD_DEPTH));
  assign drive = (state_q == OP_DRIVE) && !flush_i && (gap_q >= limit_q) && word_ok && room_ok;
  assign take_word = drive && need_word && !packet_end_q;
  assign accept_op = (state_q == OP_IDLE) && cmd_valid_i && !flush_i;
  assign cmd_ready_o = accept_op || take_word;

  always_comb begin
    next_data = data_q;
    if (need_word) begin
      next_data = packet_end_q ? '0 : wdata_arg.data;
    end
  end

  // Sample WSO on the edge that carries the pulse
  assign pulse = wrck_en_q && !flush_i;
  assign word_done = shifting_q && ((bit_idx_q == '1) || (bits_left_q == 16'd1));
  assign op_done = pulse && (bits_left_q == 16'd1);

  always_comb begin
    out_word = out_acc_q;
    out_word[bit_idx_q] = wso_i;
  end

  // Run the operations
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= OP_IDLE;
      open_q       <= 1'b0;
      packet_end_q <= 1'b0;
      shifting_q   <= 1'b0;
      op_control_q <= '0;
      bits_left_q  <= '0;
      bit_idx_q    <= '0;
      limit_q      <= GAP_W'(1);
      data_q       <= '0;
      out_acc_q    <= '0;
      wrstn_q      <= 1'b0;
    end else if (flush_i) begin
      state_q      <= OP_IDLE;
      open_q       <= 1'b0;
      packet_end_q <= 1'b0;
      shifting_q   <= 1'b0;
      out_acc_q    <= '0;
      wrstn_q      <= 1'b0;
    end else begin
      case (state_q)
        OP_IDLE: begin
          if (accept_op) begin
            open_q <= 1'b1;
            if (is_wrap) begin
              packet_end_q <= wrap_arg.final_cmd;
              op_control_q <= new_control;
              shifting_q   <= new_shifting;
              bits_left_q  <= new_bits;
              bit_idx_q    <= '0;
              limit_q      <= new_limit;
              out_acc_q    <= '0;
              if (op_code == WOP_RESET) begin
                wrstn_q <= 1'b0;
                state_q <= OP_HOLD;
              end else if (op_code inside {WOP_WIR, WOP_WDR, WOP_UPDATE, WOP_CAPTURE,
                                               WOP_TRANSFER}) begin
                wrstn_q <= 1'b1;
                if (!new_pulses) begin
                  state_q <= wrap_arg.final_cmd ? OP_CLOSE : OP_IDLE;
                end else begin
                  state_q <= wrstn_q ? OP_DRIVE : OP_WAKE;
                end
              end else begin
                state_q <= wrap_arg.final_cmd ? OP_CLOSE : OP_IDLE;
              end
            end else begin
              // A data word outside an operation has nothing to shift
              packet_end_q <= wdata_arg.final_cmd;
              state_q      <= wdata_arg.final_cmd ? OP_CLOSE : OP_IDLE;
            end
          end
        end
        OP_HOLD: state_q <= packet_end_q ? OP_CLOSE : OP_IDLE;
        OP_WAKE: state_q <= OP_DRIVE;
        OP_DRIVE: begin
          if (drive) begin
            data_q  <= next_data >> 1;
            state_q <= OP_PULSE;
            if (take_word) begin
              packet_end_q <= wdata_arg.final_cmd;
            end
          end
        end
        OP_PULSE: begin
          bits_left_q <= bits_left_q - 16'd1;
          bit_idx_q   <= bit_idx_q + BIT_IDX_W'(1);
          if (shifting_q) begin
            out_acc_q <= word_done ? '0 : out_word;
          end
          if (op_done) begin
            shifting_q <= 1'b0;
            state_q    <= packet_end_q ? OP_CLOSE : OP_IDLE;
          end else begin
            state_q <= OP_DRIVE;
          end
        end
        OP_CLOSE: begin
          if (final_done) begin
            state_q      <= OP_IDLE;
            open_q       <= 1'b0;
            packet_end_q <= 1'b0;
          end
        end
        default: state_q <= OP_IDLE;
      endcase
    end
  end

  // Drive the pins. Controls and WSI change only at an edge that carries no WRCK pulse.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrck_en_q <= 1'b0;
      control_q <= '0;
      wsi_q     <= 1'b0;
    end else if (flush_i) begin
      wrck_en_q <= 1'b0;
      control_q <= '0;
      wsi_q     <= 1'b0;
    end else begin
      wrck_en_q <= drive;
      if (drive) begin
        control_q <= op_control_q;
        wsi_q     <= shifting_q && next_data[0];
      end else if (!wrck_en_q && (state_q != OP_DRIVE)) begin
        control_q <= '0;
        wsi_q     <= 1'b0;
      end
    end
  end

  // Count core cycles since the last pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '1;
    end else if (pulse) begin
      gap_q <= GAP_W'(1);
    end else if (gap_q != '1) begin
      gap_q <= gap_q + GAP_W'(1);
    end
  end

  // Gate WRCK like the scan clock, so a flush masks a pulse that was already issued
  assign gate_enable = wrck_en_q && !flush_i;

  ctm_clock_gate u_wrck_gate (
      .clk_i        (clk_i),
      .enable_i     (gate_enable),
      .test_enable_i(test_mode_i),
      .clk_o        (wrck_o)
  );

  assign wrck_enable_o = gate_enable;
  assign wrstn_o       = wrstn_q;
  assign select_wir_o  = control_q.select_wir;
  assign shift_wr_o    = control_q.shift_wr;
  assign capture_wr_o  = control_q.capture_wr;
  assign update_wr_o   = control_q.update_wr;
  assign transfer_dr_o = control_q.transfer_dr;
  assign wsi_o         = wsi_q;

  // Hold returned words until a chunk can go out
  assign word_read     = (chunk_state_q == CHUNK_DATA) && rsp_ready_i && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_write_ptr_q <= '0;
      word_read_ptr_q  <= '0;
      word_count_q     <= '0;
    end else if (flush_i) begin
      word_write_ptr_q <= '0;
      word_read_ptr_q  <= '0;
      word_count_q     <= '0;
    end else begin
      word_write_ptr_q <= word_write_ptr_q + WORD_PTR_W'(pulse && word_done);
      word_read_ptr_q <= word_read_ptr_q + WORD_PTR_W'(word_read);
      word_count_q <= word_count_q + WORD_COUNT_W'(pulse && word_done) - WORD_COUNT_W'(word_read);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pulse && word_done) begin
      words_q[word_write_ptr_q] <= out_word;
    end
  end

  // Send five words as soon as they wait, and the rest once the packet's last operation is done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_state_q <= CHUNK_IDLE;
      chunk_final_q <= 1'b0;
      chunk_left_q  <= '0;
    end else if (flush_i) begin
      chunk_state_q <= CHUNK_IDLE;
      chunk_final_q <= 1'b0;
    end else begin
      case (chunk_state_q)
        CHUNK_IDLE: begin
          if (word_count_q >= WORD_COUNT_W'(CHUNK_WORDS)) begin
            chunk_state_q <= CHUNK_HEADER;
            chunk_final_q <= 1'b0;
            chunk_left_q  <= 3'(CHUNK_WORDS);
          end else if (state_q == OP_CLOSE) begin
            chunk_state_q <= CHUNK_HEADER;
            chunk_final_q <= 1'b1;
            chunk_left_q  <= 3'(word_count_q);
          end
        end
        CHUNK_HEADER: begin
          if (rsp_ready_i) begin
            chunk_state_q <= (chunk_left_q == '0) ? CHUNK_IDLE : CHUNK_DATA;
          end
        end
        CHUNK_DATA: begin
          if (rsp_ready_i) begin
            chunk_left_q <= chunk_left_q - 3'd1;
            if (chunk_left_q == 3'd1) begin
              chunk_state_q <= CHUNK_IDLE;
            end
          end
        end
        default: chunk_state_q <= CHUNK_IDLE;
      endcase
    end
  end

  assign final_done = chunk_final_q && rsp_ready_i && !flush_i &&
                      (((chunk_state_q == CHUNK_HEADER) && (chunk_left_q == '0)) ||
                       ((chunk_state_q == CHUNK_DATA) && (chunk_left_q == 3'd1)));

  always_comb begin
    chunk_header             = '0;
    chunk_header.ptype       = PKT_WRAP_DATA;
    chunk_header.final_chunk = chunk_final_q;
    rsp_valid_o              = chunk_state_q != CHUNK_IDLE;
    if (chunk_state_q == CHUNK_HEADER) begin
      rsp_o = rsp_t'{last: chunk_left_q == '0, data: word_t'(chunk_header)};
    end else begin
      rsp_o = rsp_t'{last: chunk_left_q == 3'd1, data: words_q[word_read_ptr_q]};
    end
  end

  assign busy_o = open_q;

  // Checks
  `CTM_ASSERT_INIT(arguments_fit, (CMD_WRAP_W <= CMD_ARG_W) && (CMD_WDATA_W <= CMD_ARG_W))
  `CTM_ASSERT(controls_stable_at_wrck, clk_i, rst_ni, gate_enable |=> $stable({control_q, wsi_q}))
  `CTM_ASSERT(single_wrck_pulse, clk_i, rst_ni, wrck_en_q |=> !wrck_en_q)
  `CTM_ASSERT(wrck_spacing, clk_i, rst_ni, drive |-> gap_q >= limit_q && limit_q != '0)
  `CTM_ASSERT(wrstn_ahead_of_wrck, clk_i, rst_ni, gate_enable |-> wrstn_q && $past(wrstn_q))
  `CTM_ASSERT(
      controls_low_when_idle, clk_i, rst_ni,
      state_q inside {OP_IDLE, OP_CLOSE, OP_HOLD} && !wrck_en_q |=> control_q == '0 && !wsi_q)
  `CTM_ASSERT(
      data_follows_operation, clk_i, rst_ni,
      state_q == OP_DRIVE && need_word && !packet_end_q && cmd_valid_i |-> cmd_i.cmd == CMD_WDATA)
  `CTM_ASSERT(words_in_range, clk_i, rst_ni, word_count_q <= WORD_COUNT_W'(WORD_DEPTH))
  `CTM_ASSERT(word_fifo_no_overflow, clk_i, rst_ni,
              pulse && word_done && !word_read |-> word_count_q < WORD_COUNT_W'(WORD_DEPTH))
  `CTM_ASSERT(chunk_word_present, clk_i, rst_ni, chunk_state_q == CHUNK_DATA |-> word_count_q != '0)
  `CTM_ASSERT(full_chunk_not_final, clk_i, rst_ni,
              chunk_state_q == CHUNK_HEADER && !chunk_final_q |-> chunk_left_q == 3'(CHUNK_WORDS))
  `CTM_ASSERT(
      final_chunk_short, clk_i, rst_ni,
      chunk_state_q == CHUNK_HEADER && chunk_final_q |-> chunk_left_q < 3'(CHUNK_WORDS) && word_count_q == WORD_COUNT_W'(chunk_left_q))
  `CTM_ASSERT(final_chunk_closes, clk_i, rst_ni,
              chunk_state_q != CHUNK_IDLE && chunk_final_q |-> state_q == OP_CLOSE && open_q)
  `CTM_ASSERT(one_final_chunk, clk_i, rst_ni, final_done |=> !open_q && chunk_state_q == CHUNK_IDLE)
  `CTM_ASSERT(chunk_held, clk_i, rst_ni,
              rsp_valid_o && !rsp_ready_i && !flush_i |=> rsp_valid_o && $stable(rsp_o))
  `CTM_ASSERT(close_after_end, clk_i, rst_ni, state_q == OP_CLOSE |-> packet_end_q)

endmodule
