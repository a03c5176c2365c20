// Endpoint network control

`include "ctm_assert.svh"

module ctm_ep_net
  import ctm_pkg::*;
#(
    parameter int unsigned EP_ID = 0,
    parameter int unsigned BRANCHES = ctm_pkg::NUM_BRANCHES,
    parameter int unsigned BRANCH_HOPS = ctm_pkg::HOPS
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic fwd_valid_i,
    input  fwd_t fwd_i,
    output logic fwd_ready_o,
    output ack_t ack_o,

    input  logic core_up_i,
    input  logic heartbeat_i,
    input  logic ack_toggle_i,
    input  logic queue_up_i,
    output logic flush_o,
    output logic flush_hard_o,
    output logic ep_up_o,

    output ep_group_t group_o,
    output ep_shape_t shape_o,
    output logic [15:0] length_o,

    output logic         shift_hdr_o,
    output logic  [15:0] shift_groups_o,
    output logic         word_valid_o,
    output fwd_t         word_o,
    input  logic         word_ready_i,
    output logic         req_valid_o,
    output cmd_t         req_o,
    output word_t        req_expected_o,
    input  logic         req_ready_i,
    input  logic  [ 1:0] dropped_i,

    output logic             query_valid_o,
    output logic      [ 7:0] query_tag_o,
    output logic             query_wrap_o,
    output logic             query_sign_o,
    output cmd_sign_t        query_sign_ctl_o,
    input  logic             query_ready_i,
    output logic             clear_o,
    output logic             missed_o,
    output logic      [15:0] dropped_count_o
);

  localparam int unsigned HOP = EP_ID / BRANCHES;
  localparam int unsigned TIMER_W = 16;
  localparam logic [TIMER_W-1:0] TIMEOUT_RESET = TIMER_W'(256);
  localparam int unsigned INDEX_W = 2;
  localparam int unsigned WRAP_LEFT_W = 12;
  localparam logic [3:0] WRAP_NO_OP = 4'hF;

  // Input buffer
  logic [1:0] count_q, count_d;
  fwd_t entry0_q, entry0_d;
  fwd_t entry1_q, entry1_d;
  logic ready_q;
  logic push;
  logic pop;
  logic head_valid;
  fwd_t head;

  // Message tracking
  logic in_msg_q;
  msg_type_e msg_type_q;
  logic [INDEX_W-1:0] index_q;
  msg_hdr_t hdr_q;
  logic selected_q;
  msg_hdr_t head_hdr;
  launch_t head_launch;
  logic head_ready;
  logic own_bit;
  logic launch_hit;
  logic cfg_value;
  logic cfg_core;
  logic cfg_shaping;
  logic cfg_reg_write;
  cmd_cfg_t cfg_arg;
  cmd_unload_t unload_arg;

  // SIGN message
  logic sign_hit_q;
  logic [15:0] sign_id_q;
  logic sign_owned;
  sign_id_t head_sign_id;
  cmd_sign_t sign_arg;

  // WRAP message
  logic wrap_live_q;
  logic wrap_pop;
  logic [WRAP_LEFT_W-1:0] wrap_left_q;
  logic wrap_is_op;
  logic wrap_shifts;
  logic [16:0] wrap_bits_rounded;
  wrap_op_t wrap_op;
  cmd_wrap_t wrap_arg;
  cmd_wrap_t wrap_empty_arg;
  cmd_wdata_t wdata_arg;

  // Registers
  ep_group_t group_q;
  ep_shape_t shape_q;
  logic [15:0] length_q;
  logic [TIMER_W-1:0] timeout_q;

  // Acknowledgment
  ack_t ack_q;
  logic wait_ack_q;
  logic missed_q;
  logic ack_prev_q;
  logic ack_edge;

  // Domain monitor
  logic down_q;
  logic hard_q;
  logic edge_seen_q;
  logic heartbeat_prev_q;
  logic heartbeat_edge;
  logic [TIMER_W-1:0] timer_q;
  logic timed_out;
  logic ep_up;

  logic [15:0] dropped_q;
  logic [16:0] dropped_sum;
  logic unused_fields;

  // Buffer the lane
  assign head_valid = count_q != '0;
  assign head = entry0_q;
  assign push = fwd_valid_i && fwd_ready_o;
  assign pop = head_valid && head_ready;
  assign fwd_ready_o = ready_q;

  always_comb begin
    count_d  = count_q + 2'(push) - 2'(pop);
    entry0_d = entry0_q;
    entry1_d = entry1_q;
    if (pop) begin
      entry0_d = entry1_q;
    end
    if (push) begin
      if (count_q - 2'(pop) == '0) begin
        entry0_d = fwd_i;
      end else begin
        entry1_d = fwd_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      count_q <= count_d;
      ready_q <= count_d != 2'd2;
    end
  end

  always_ff @(posedge clk_i) begin
    entry0_q <= entry0_d;
    entry1_q <= entry1_d;
  end

  // Ignore reserved fields
  assign unused_fields = ^{hdr_q.mtype, hdr_q.reserved, head_launch.reserved, head_launch.pulses,
                           wrap_op.reserved, wrap_bits_rounded[4:0], head_sign_id.reserved};

  // Decode the head word
  assign head_hdr = msg_hdr_t'(head.data);
  assign head_launch = launch_t'(head.data);
  assign head_sign_id = sign_id_t'(head.data);
  assign own_bit = head.data[HOP];
  assign launch_hit = group_q.member && head_launch.groups[group_q.group_id];
  assign cfg_value = head_valid && !head.sop && in_msg_q && (msg_type_q == MSG_CFG) &&
      (index_q == INDEX_W'(2));
  assign cfg_core = reg_is_core(hdr_q.arg[7:0]);
  assign sign_owned = hdr_q.tag[7] || hdr_q.tag[6];
  assign cfg_shaping = (hdr_q.arg[7:0] == REG_EP_GROUP) || (hdr_q.arg[7:0] == REG_EP_SHAPE) ||
      (hdr_q.arg[7:0] == REG_EP_LENGTH);

  always_comb begin
    cfg_arg = '0;
    cfg_arg.tag = hdr_q.tag;
    cfg_arg.addr = hdr_q.arg[7:0];
    cfg_arg.value = head.data[15:0];

    sign_arg = '0;
    sign_arg.check = hdr_q.tag[7];
    sign_arg.report = hdr_q.tag[6];
    sign_arg.sig_id = sign_id_q;

    unload_arg = '0;
    unload_arg.cycles = hdr_q.arg;
    unload_arg.chains = shape_q.chains;
    unload_arg.divider = (shape_q.divider == '0) ? 8'd1 : shape_q.divider;
  end

  // Split a WRAP message into operations and their data words
  assign wrap_op = wrap_op_t'(head.data);
  assign wrap_is_op = wrap_left_q == '0;
  assign wrap_shifts = (wrap_op.op == WOP_WIR) || (wrap_op.op == WOP_WDR);
  assign wrap_bits_rounded = {1'b0, wrap_op.bits} + 17'd31;

  always_comb begin
    wrap_arg = '0;
    wrap_arg.final_cmd = head.eop;
    wrap_arg.divider = shape_q.divider;
    wrap_arg.op = wrap_op.op;
    wrap_arg.wir_select = wrap_op.wir_select;
    wrap_arg.bits = wrap_op.bits;

    wrap_empty_arg = '0;
    wrap_empty_arg.final_cmd = 1'b1;
    wrap_empty_arg.op = WRAP_NO_OP;

    wdata_arg = '0;
    wdata_arg.final_cmd = head.eop;
    wdata_arg.data = head.data;
  end

  always_comb begin
    head_ready = 1'b1;
    word_valid_o = 1'b0;
    req_valid_o = 1'b0;
    req_o = '0;
    query_valid_o = 1'b0;
    query_wrap_o = 1'b0;
    query_sign_o = 1'b0;

    if (head_valid && head.sop) begin
      if (head_hdr.mtype == MSG_LAUNCH && launch_hit) begin
        req_valid_o = 1'b1;
        req_o.cmd   = CMD_LAUNCH;
        req_o.arg   = CMD_ARG_W'(head_hdr.tag[1:0]);
        head_ready  = req_ready_i;
      end else if (head_hdr.mtype == MSG_ABORT) begin
        req_valid_o = 1'b1;
        req_o.cmd   = CMD_ABORT;
        head_ready  = req_ready_i;
      end
    end else if (head_valid && in_msg_q) begin
      case (msg_type_q)
        MSG_SHIFT: begin
          word_valid_o = 1'b1;
          head_ready   = word_ready_i;
        end
        MSG_CFG: begin
          if (cfg_value && selected_q && cfg_core) begin
            req_valid_o = 1'b1;
            req_o.cmd   = CMD_CFG;
            req_o.arg   = CMD_ARG_W'(cfg_arg);
            head_ready  = req_ready_i;
          end else if (cfg_value && selected_q && cfg_shaping && ep_up) begin
            req_valid_o = 1'b1;
            req_o.cmd   = CMD_ABORT;
            head_ready  = req_ready_i;
          end
        end
        MSG_UNLOAD: begin
          if (index_q == INDEX_W'(1) && own_bit) begin
            req_valid_o = 1'b1;
            req_o.cmd   = CMD_UNLOAD;
            req_o.arg   = CMD_ARG_W'(unload_arg);
            head_ready  = req_ready_i;
          end
        end
        MSG_STATUS: begin
          if (index_q == INDEX_W'(1) && own_bit) begin
            req_valid_o = query_ready_i;
            req_o.cmd = CMD_STATUS;
            req_o.arg = CMD_ARG_W'(hdr_q.tag);
            head_ready = query_ready_i && req_ready_i;
            query_valid_o = query_ready_i && req_ready_i;
          end
        end
        // Own a WRAP packet from its mask word, like a status query. Words of a packet whose
        // domain went down are dropped, also once the domain is back up, because the packet has
        // had its answer.
        MSG_WRAP: begin
          if (index_q == INDEX_W'(1) && own_bit) begin
            query_wrap_o = 1'b1;
            if (head.eop && ep_up) begin
              req_valid_o   = query_ready_i;
              req_o.cmd     = CMD_WRAP;
              req_o.arg     = CMD_ARG_W'(wrap_empty_arg);
              head_ready    = query_ready_i && req_ready_i;
              query_valid_o = query_ready_i && req_ready_i;
            end else begin
              head_ready    = query_ready_i;
              query_valid_o = query_ready_i;
            end
          end else if (index_q != INDEX_W'(1) && selected_q && (wrap_live_q || !ep_up)) begin
            req_valid_o = 1'b1;
            req_o.cmd   = wrap_is_op ? CMD_WRAP : CMD_WDATA;
            req_o.arg   = wrap_is_op ? CMD_ARG_W'(wrap_arg) : CMD_ARG_W'(wdata_arg);
            head_ready  = req_ready_i;
          end
        end
        // Own a SIGN with CHECK or REPORT set as it is taken, and hand both entries to the
        // slicer with the expected signature word
        MSG_SIGN: begin
          if (index_q == INDEX_W'(2) && sign_hit_q) begin
            req_o.cmd = CMD_SIGN;
            req_o.arg = CMD_ARG_W'(sign_arg);
            if (sign_owned) begin
              req_valid_o   = query_ready_i;
              head_ready    = query_ready_i && req_ready_i;
              query_valid_o = query_ready_i && req_ready_i;
              query_sign_o  = 1'b1;
            end else begin
              req_valid_o = 1'b1;
              head_ready  = req_ready_i;
            end
          end
        end
        MSG_LAUNCH, MSG_ABORT: ;
        default: ;
      endcase
    end
  end

  assign query_tag_o = hdr_q.tag;
  assign query_sign_ctl_o = sign_arg;
  assign req_expected_o = head.data;
  assign shift_hdr_o = pop && head.sop && (head_hdr.mtype == MSG_SHIFT);
  assign shift_groups_o = head_hdr.arg;
  assign word_o = head;
  assign cfg_reg_write = pop && cfg_value && selected_q;
  assign clear_o = cfg_reg_write && (hdr_q.arg[7:0] == REG_CLEAR) && ep_up;

  // Follow the message
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_msg_q   <= 1'b0;
      msg_type_q <= MSG_ABORT;
      index_q    <= '0;
      hdr_q      <= '0;
      selected_q <= 1'b0;
    end else if (pop) begin
      if (head.sop) begin
        in_msg_q   <= !head.eop;
        msg_type_q <= head_hdr.mtype;
        index_q    <= INDEX_W'(1);
        hdr_q      <= head_hdr;
        selected_q <= 1'b0;
      end else begin
        if (head.eop) begin
          in_msg_q <= 1'b0;
        end
        if (index_q != '1) begin
          index_q <= index_q + 1'b1;
        end
        if (index_q == INDEX_W'(1)) begin
          selected_q <= own_bit;
        end
      end
    end
  end

  // Select a SIGN by the group held when its header arrives, and keep its signature id
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sign_hit_q <= 1'b0;
      sign_id_q  <= '0;
    end else if (pop) begin
      if (head.sop) begin
        sign_hit_q <= (head_hdr.mtype == MSG_SIGN) && launch_hit;
      end else if (in_msg_q && (msg_type_q == MSG_SIGN) && (index_q == INDEX_W'(1))) begin
        sign_id_q <= head_sign_id.sig_id;
      end
    end
  end

  // Follow the operations of a WRAP message
  assign wrap_pop = pop && !head.sop && in_msg_q && (msg_type_q == MSG_WRAP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrap_live_q <= 1'b0;
      wrap_left_q <= '0;
    end else begin
      if (wrap_pop) begin
        if (index_q == INDEX_W'(1)) begin
          wrap_left_q <= '0;
        end else if (wrap_is_op) begin
          wrap_left_q <= wrap_shifts ? wrap_bits_rounded[16:5] : '0;
        end else begin
          wrap_left_q <= wrap_left_q - 1'b1;
        end
      end

      if (wrap_pop && (index_q == INDEX_W'(1))) begin
        wrap_live_q <= own_bit && ep_up;
      end else if (!ep_up) begin
        wrap_live_q <= 1'b0;
      end
    end
  end

  // Write the endpoint registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q   <= '0;
      shape_q   <= '0;
      length_q  <= '0;
      timeout_q <= TIMEOUT_RESET;
    end else if (cfg_reg_write) begin
      case (reg_addr_e'(hdr_q.arg[7:0]))
        REG_EP_GROUP: group_q <= ep_group_t'(head.data);
        REG_EP_SHAPE: shape_q <= ep_shape_t'(head.data);
        REG_EP_LENGTH: length_q <= head.data[15:0];
        REG_EP_TIMEOUT: timeout_q <= head.data[TIMER_W-1:0];
        REG_TILE_CTL, REG_COMMON1, REG_COMMON2, REG_COMMON3, REG_CLEAR: ;
        default: ;
      endcase
    end
  end

  assign group_o = group_q;
  assign shape_o = shape_q;
  assign length_o = length_q;

  // Watch the heartbeat
  assign heartbeat_edge = heartbeat_i ^ heartbeat_prev_q;
  assign timed_out = timer_q >= timeout_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heartbeat_prev_q <= 1'b0;
      timer_q          <= '0;
      down_q           <= 1'b1;
      edge_seen_q      <= 1'b0;
    end else begin
      heartbeat_prev_q <= heartbeat_i;
      if (heartbeat_edge || !core_up_i) begin
        timer_q <= '0;
      end else if (timer_q != '1) begin
        timer_q <= timer_q + 1'b1;
      end

      if (!down_q) begin
        if (!core_up_i || timed_out) begin
          down_q      <= 1'b1;
          edge_seen_q <= 1'b0;
        end
      end else if (!core_up_i) begin
        edge_seen_q <= 1'b0;
      end else if (heartbeat_edge) begin
        edge_seen_q <= 1'b1;
        if (edge_seen_q) begin
          down_q <= 1'b0;
        end
      end
    end
  end

  // The flush is the down flop itself, so it is set in network reset and clears once the
  // heartbeat has returned. Traffic waits further until the queue's write side is out of reset.
  assign flush_o = down_q;
  assign flush_hard_o = hard_q;

  // Clear the core side asynchronously only once its heartbeat is lost, because its clock has
  // then stopped and no edge can meet the change
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hard_q <= 1'b0;
    end else begin
      hard_q <= core_up_i && timed_out;
    end
  end
  assign ep_up = !down_q && queue_up_i;
  assign ep_up_o = ep_up;

  // Complete configuration writes
  assign ack_edge = ack_toggle_i ^ ack_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_prev_q <= 1'b0;
      ack_q      <= '0;
      wait_ack_q <= 1'b0;
      missed_q   <= 1'b0;
    end else begin
      ack_prev_q <= ack_toggle_i;
      if (pop && head.sop && head_hdr.mtype == MSG_CFG) begin
        ack_q.tag          <= head_hdr.tag;
        ack_q.done         <= 1'b0;
        ack_q.missed       <= '0;
        ack_q.first_valid  <= 1'b0;
        ack_q.first_missed <= '0;
        wait_ack_q         <= 1'b0;
      end else if (pop && cfg_value) begin
        if (selected_q && cfg_core && !ep_up) begin
          ack_q.done         <= 1'b1;
          ack_q.missed       <= 8'd1;
          ack_q.first_valid  <= 1'b1;
          ack_q.first_missed <= ep_id_t'(EP_ID);
          missed_q           <= 1'b1;
        end else if (selected_q && cfg_core) begin
          wait_ack_q <= 1'b1;
        end else begin
          ack_q.done <= 1'b1;
          missed_q   <= 1'b0;
        end
      end else if (wait_ack_q && !ep_up) begin
        ack_q.done         <= 1'b1;
        ack_q.missed       <= 8'd1;
        ack_q.first_valid  <= 1'b1;
        ack_q.first_missed <= ep_id_t'(EP_ID);
        wait_ack_q         <= 1'b0;
        missed_q           <= 1'b1;
      end else if (wait_ack_q && ack_edge) begin
        ack_q.done <= 1'b1;
        wait_ack_q <= 1'b0;
        missed_q   <= 1'b0;
      end
    end
  end

  assign ack_o = ack_q;
  assign missed_o = missed_q;

  // Count dropped commands
  assign dropped_sum = {1'b0, dropped_q} + 17'(dropped_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= '0;
    end else if (dropped_sum[16]) begin
      dropped_q <= '1;
    end else begin
      dropped_q <= dropped_sum[15:0];
    end
  end

  assign dropped_count_o = dropped_q;

  // Checks
  `CTM_ASSERT(buffer_in_range, clk_i, rst_ni, count_q <= 2'd2)
  `CTM_ASSERT(no_push_when_full, clk_i, rst_ni, push |-> count_q != 2'd2)
  `CTM_ASSERT(fwd_held, clk_i, rst_ni, fwd_valid_i && !fwd_ready_o |=> fwd_valid_i && $stable(fwd_i
                                                                                                 ))
  `CTM_ASSERT(query_with_command, clk_i, rst_ni,
              query_valid_o && !query_wrap_o |-> req_valid_o && req_ready_i)
  `CTM_ASSERT(
      sign_query_with_command, clk_i, rst_ni,
      query_valid_o && query_sign_o |-> req_valid_o && req_ready_i && (req_o.cmd == CMD_SIGN))
  `CTM_ASSERT(sign_query_owned, clk_i, rst_ni,
              query_valid_o && query_sign_o |-> query_sign_ctl_o.check || query_sign_ctl_o.report)
  `CTM_ASSERT(wrap_query_on_mask_word, clk_i, rst_ni,
              query_valid_o && query_wrap_o |-> index_q == INDEX_W'(1) && own_bit && pop)
  `CTM_ASSERT(flush_while_down, clk_i, rst_ni, down_q |-> !ep_up)
  `CTM_ASSERT(wait_only_when_open, clk_i, rst_ni, wait_ack_q |-> !ack_q.done)
  `CTM_ASSERT_INIT(hop_in_range, HOP < BRANCH_HOPS)

endmodule
