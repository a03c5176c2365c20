// Run-length decoder properties

`include "fv_check.svh"

module fv_rl_decode
  import ctm_pkg::*;
#(
    parameter  int unsigned HISTORY     = 4,
    parameter  int unsigned COUNT_W     = 3,
    parameter  int unsigned QUEUE_DEPTH = 8,
    localparam int unsigned QUEUE_W     = $clog2(QUEUE_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input frm_t in_i,
    input logic out_ready_i
);

  localparam int unsigned HIST_W = $clog2(HISTORY);

  // Input states of the harness expander
  typedef enum logic [2:0] {
    IN_BETWEEN,
    IN_PLAIN,
    IN_HEADER_FAULT,
    IN_WORD0,
    IN_DESCRIPTORS,
    IN_TOKEN,
    IN_LITERAL,
    IN_DROP
  } in_state_e;

  // One expected piece of output: a beat, or a run of REPEAT words
  typedef struct packed {
    logic        run;
    logic        body;
    logic        rl_close;
    logic        header_fault;
    logic        fault;
    logic [15:0] body_words;
    logic [5:0]  distance;
    logic [16:0] count;
    frm_t        beat;
  } piece_t;

  logic                    in_ready;
  logic                    out_valid;
  frm_t                    out_beat;

  logic                    first_q = 1'b1;
  logic                    take;
  logic                    give;
  in_state_e               state_q;
  in_state_e               state_d;
  logic      [       15:0] left_q;
  logic      [       15:0] left_d;
  logic      [        3:0] groups_q;
  logic      [        3:0] groups_d;
  logic      [       15:0] body_q;
  logic      [       15:0] body_d;
  logic      [       15:0] scheduled_q;
  logic      [       15:0] scheduled_d;
  logic      [        4:0] descriptors_q;
  logic      [        4:0] descriptors_d;
  logic      [       16:0] literal_q;
  logic      [       16:0] literal_d;
  logic                    length_fault_q;
  logic                    length_fault_d;
  logic                    fault_q;
  logic                    fault_d;
  logic                    push;
  piece_t                  piece;

  piece_t                  queue_q        [QUEUE_DEPTH];
  logic      [QUEUE_W-1:0] head_q;
  logic      [QUEUE_W-1:0] tail_q;
  logic      [  QUEUE_W:0] held_q;
  piece_t                  head;
  logic                    owed;
  logic      [       16:0] run_done_q;
  word_t                   history_q      [    HISTORY];
  logic      [       16:0] body_out_q;
  logic                    open_q;
  logic                    rl_open_q;
  frm_t                    want;
  logic                    want_body;
  logic                    held_valid_q;
  frm_t                    held_beat_q;
  logic                    waiting_q;
  frm_t                    waiting_beat_q;
  `FV_FAILURE_COUNT

  ctm_rl_decode #(
      .HISTORY(HISTORY),
      .COUNT_W(COUNT_W)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_i       (in_i),
      .in_ready_o (in_ready),
      .out_valid_o(out_valid),
      .out_o      (out_beat),
      .out_ready_i(out_ready_i)
  );

  // Start in reset
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Leave the start to the testbench in simulation, which needs a falling reset edge at 1 ps
`ifdef SYNTHESIS
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end
`endif

  assign take = in_valid_i && in_ready;
  assign give = out_valid && out_ready_i;

  // Expand each input beat into the pieces of output that it owes
  always_comb begin
    pkt_hdr_t    header;
    rl_token_t   token;
    logic [15:0] missing;
    logic [ 5:0] distance;
    logic [16:0] count;
    logic [16:0] expanded;

    state_d = state_q;
    left_d = left_q;
    groups_d = groups_q;
    body_d = body_q;
    scheduled_d = scheduled_q;
    descriptors_d = descriptors_q;
    literal_d = literal_q;
    length_fault_d = length_fault_q;
    fault_d = fault_q;
    push = 1'b0;
    piece = '0;
    piece.beat = in_i;
    piece.body_words = body_q;

    header = pkt_hdr_t'(in_i.data);
    token = rl_token_t'(in_i.data);
    missing = body_q - scheduled_q;
    distance = 6'(token.distance_m1) + 6'd1;
    count = 17'(token.count_m1) + 17'd1;
    expanded = 17'(in_i.data[15:0]);

    if (take) begin
      if (in_i.kind == FRM_HDR) begin
        push = 1'b1;
        left_d = header.length;
        groups_d = header.aux;
        fault_d = 1'b0;
        length_fault_d = 1'b0;
        scheduled_d = '0;
        body_d = '0;
        if (header.ptype != PKT_RLSHIFT) begin
          state_d = IN_PLAIN;
        end else if (header.aux == 4'd0 || header.aux > 4'd8 ||
                     17'(header.length) < 17'(2 * header.aux) + 17'd1) begin
          state_d = IN_HEADER_FAULT;
        end else begin
          state_d = IN_WORD0;
        end
      end else if (in_i.kind == FRM_DATA) begin
        left_d = left_q - 16'd1;
        case (state_q)
          IN_PLAIN: push = 1'b1;
          IN_WORD0: begin
            if (expanded < 17'(2 * groups_q)) begin
              length_fault_d = 1'b1;
              state_d = IN_DROP;
            end else if (in_i.data[31:16] != '0) begin
              fault_d = 1'b1;
              state_d = IN_DROP;
            end else begin
              body_d = in_i.data[15:0] - 16'(2 * groups_q);
              descriptors_d = 5'(2 * groups_q);
              state_d = IN_DESCRIPTORS;
            end
          end
          IN_DESCRIPTORS: begin
            push = 1'b1;
            descriptors_d = descriptors_q - 5'd1;
            if (descriptors_q == 5'd1) state_d = IN_TOKEN;
          end
          IN_TOKEN: begin
            if (token.op[1] || token.reserved != '0 ||
                (token.op == RL_LITERAL && token.distance_m1 != '0) ||
                (COUNT_W < 16 && (token.count_m1 >> COUNT_W) != '0)) begin
              fault_d = 1'b1;
              state_d = IN_DROP;
            end else if (token.op == RL_REPEAT) begin
              if (17'(distance) > 17'(scheduled_q) || distance > 6'(HISTORY)) begin
                fault_d = 1'b1;
                state_d = IN_DROP;
              end else begin
                piece.run = 1'b1;
                piece.body = 1'b1;
                piece.distance = distance;
                piece.count = (count > 17'(missing)) ? 17'(missing) : count;
                push = piece.count != '0;
                scheduled_d = scheduled_q + 16'(piece.count);
                if (count > 17'(missing)) begin
                  fault_d = 1'b1;
                  state_d = IN_DROP;
                end
              end
            end else if (missing == '0) begin
              fault_d = 1'b1;
              state_d = IN_DROP;
            end else begin
              literal_d = count;
              state_d = IN_LITERAL;
            end
          end
          IN_LITERAL: begin
            push = 1'b1;
            piece.body = 1'b1;
            scheduled_d = scheduled_q + 16'd1;
            literal_d = literal_q - 17'd1;
            if (literal_q == 17'd1) begin
              state_d = IN_TOKEN;
            end else if (scheduled_d == body_q) begin
              fault_d = 1'b1;
              state_d = IN_DROP;
            end
          end
          default: begin
          end
        endcase
      end else if (state_q == IN_BETWEEN || state_q == IN_PLAIN) begin
        push = 1'b1;
        state_d = IN_BETWEEN;
      end else begin
        // Close an RLSHIFT with its own verdict
        push = 1'b1;
        piece.rl_close = 1'b1;
        piece.header_fault = state_q == IN_HEADER_FAULT;
        piece.fault = fault_q || length_fault_q || !(state_q == IN_TOKEN && scheduled_q == body_q);
        if (in_i.kind == FRM_ERR || !in_i.good || state_q == IN_HEADER_FAULT) begin
          piece.beat = in_i;
        end else if (length_fault_q) begin
          piece.beat = {FRM_ERR, 1'b0, 24'h0, ERR_LENGTH};
        end else if (piece.fault) begin
          piece.beat = {FRM_ERR, 1'b0, 24'h0, ERR_ENCODING};
        end
        state_d = IN_BETWEEN;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= IN_BETWEEN;
      left_q <= '0;
      groups_q <= '0;
      body_q <= '0;
      scheduled_q <= '0;
      descriptors_q <= '0;
      literal_q <= '0;
      length_fault_q <= 1'b0;
      fault_q <= 1'b0;
    end else begin
      state_q <= state_d;
      left_q <= left_d;
      groups_q <= groups_d;
      body_q <= body_d;
      scheduled_q <= scheduled_d;
      descriptors_q <= descriptors_d;
      literal_q <= literal_d;
      length_fault_q <= length_fault_d;
      fault_q <= fault_d;
    end
  end

  // Give the beat that the head piece owes, or the piece of this cycle, because a beat outside an
  // RLSHIFT may pass the decoder in the cycle that it arrives
  assign owed = held_q != '0 || push;
  assign head = (held_q == '0) ? piece : queue_q[head_q];

  always_comb begin
    want = head.beat;
    want_body = head.body;
    if (head.run) begin
      want.kind = FRM_DATA;
      want.good = 1'b1;
      want.data = history_q[HIST_W'(head.distance-6'd1)];
    end
  end

  // Keep the pieces in order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      held_q <= '0;
      run_done_q <= '0;
    end else begin
      if (push) begin
        queue_q[tail_q] <= piece;
        tail_q <= tail_q + QUEUE_W'(1);
      end
      if (give && owed) begin
        if (!head.run || run_done_q + 17'd1 == head.count) begin
          head_q <= head_q + QUEUE_W'(1);
          run_done_q <= '0;
        end else begin
          run_done_q <= run_done_q + 17'd1;
        end
      end
      held_q <= held_q + (QUEUE_W + 1)'(push) -
          (QUEUE_W + 1)'(give && owed && (!head.run || run_done_q + 17'd1 == head.count));
    end
  end

  // Follow the output side: body words, history and open packets
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_out_q <= '0;
      open_q <= 1'b0;
      rl_open_q <= 1'b0;
      for (int i = 0; i < HISTORY; i++) history_q[i] <= '0;
    end else if (give) begin
      if (out_beat.kind == FRM_HDR) begin
        open_q <= 1'b1;
        rl_open_q <= out_beat.data[31:28] == PKT_RLSHIFT;
        body_out_q <= '0;
      end else if (out_beat.kind != FRM_DATA) begin
        open_q <= 1'b0;
        rl_open_q <= 1'b0;
      end else if (want_body) begin
        body_out_q <= body_out_q + 17'd1;
        history_q[0] <= out_beat.data;
        for (int i = 1; i < HISTORY; i++) history_q[i] <= history_q[i-1];
      end
    end
  end

  // Hold both beats while they wait
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_beat_q <= '0;
      waiting_q <= 1'b0;
      waiting_beat_q <= '0;
    end else begin
      held_valid_q <= out_valid && !out_ready_i;
      held_beat_q <= out_beat;
      waiting_q <= in_valid_i && !in_ready;
      waiting_beat_q <= in_i;
    end
  end

  // Take only streams that the framer sends, held while they wait
  input_held : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !waiting_q || (in_valid_i && in_i == waiting_beat_q));
  input_framed :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    !in_valid_i ||
    ((state_q == IN_BETWEEN) ? ((in_i.kind == FRM_HDR && in_i.good && in_i.data[31:28] != 4'h0 &&
      in_i.data[31:28] != 4'hF) ||
      (in_i.kind == FRM_ERR && !in_i.good && in_i.data[7:0] == ERR_HDR_CHECK)) :
    (left_q != '0) ? (in_i.kind == FRM_DATA && in_i.good ||
      in_i.kind == FRM_ERR && !in_i.good && in_i.data == {24'h0, ERR_CUT}) :
    (in_i.kind == FRM_CRC ||
      in_i.kind == FRM_ERR && !in_i.good && in_i.data == {24'h0, ERR_CUT})));

  // Check the output beats against the expansion
  output_owed : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !give || owed) `FV_FAIL
  output_expanded : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !give || !owed || out_beat == want) `FV_FAIL
  room_for_input : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !push || held_q < (QUEUE_W + 1)'(QUEUE_DEPTH)) `FV_FAIL
  output_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !held_valid_q || (out_valid && out_beat == held_beat_q)) `FV_FAIL

  // Check the body length and the verdict of each RLSHIFT
  body_within_length : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(give && owed && want_body) || (rl_open_q && body_out_q < 17'(head.body_words)))
  `FV_FAIL
  close_within_length : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(give && head.rl_close && !head.header_fault) || body_out_q <= 17'(head.body_words)) `FV_FAIL
  good_only_when_complete : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(give && rl_open_q && out_beat.kind == FRM_CRC && out_beat.good) ||
    head.header_fault || (!head.fault && body_out_q == 17'(head.body_words))) `FV_FAIL
  one_close : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !give || (out_beat.kind == FRM_HDR) == !open_q ||
    (out_beat.kind == FRM_ERR && !open_q && out_beat.data[7:0] == ERR_HDR_CHECK)) `FV_FAIL
  nothing_in_reset : assert property (@(posedge clk_i)
    rst_ni || (!out_valid && !in_ready)) `FV_FAIL

  // Cover the outcomes
  good_packet : cover property (@(posedge clk_i) disable iff (!rst_ni)
    give && rl_open_q && out_beat.kind == FRM_CRC && out_beat.good && body_out_q > 17'd1);
  encoding_close : cover property (@(posedge clk_i) disable iff (!rst_ni)
    give && out_beat.kind == FRM_ERR && out_beat.data[7:0] == ERR_ENCODING && body_out_q != '0);
  length_close : cover property (@(posedge clk_i) disable iff (!rst_ni)
    give && out_beat.kind == FRM_ERR && out_beat.data[7:0] == ERR_LENGTH);
  far_repeat : cover property (@(posedge clk_i) disable iff (!rst_ni)
    give && head.run && head.distance == 6'(HISTORY));
  input_held_in_repeat : cover property (@(posedge clk_i) disable iff (!rst_ni)
    give && head.run && in_valid_i && !in_ready);

endmodule
