// SIGN ownership properties

`include "fv_check.svh"

module fv_ep_sign
  import ctm_pkg::*;
#(
    parameter  int unsigned COUNT_W     = 4,
    localparam int unsigned SLOTS       = 8,
    localparam int unsigned SLOT_W      = $clog2(SLOTS),
    localparam int unsigned QUERIES     = 4,
    localparam int unsigned QUERY_PTR_W = $clog2(QUERIES),
    localparam int unsigned BEAT_W      = 3
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        ep_up_i,
    input logic        commands_idle_i,
    input logic        query_valid_i,
    input logic        query_sign_i,
    input logic        query_check_i,
    input logic        query_report_i,
    input logic        clear_i,
    input logic        missed_i,
    input logic [15:0] dropped_i,
    input logic        core_valid_i,
    input rsp_t        core_i,
    input logic        rsp_ready_i
);

  localparam int unsigned EP_ID = 5;

  // Encoding of the unit's assembly states, which Yosys cannot name through the hierarchy
  localparam logic [2:0] UNIT_IDLE = 3'd0;
  localparam logic [2:0] UNIT_STATUS = 3'd1;
  localparam logic [2:0] UNIT_CHUNK = 3'd2;
  localparam logic [2:0] UNIT_SKIP = 3'd3;
  localparam logic [2:0] UNIT_SIGN = 3'd4;
  localparam logic [2:0] UNIT_SEND = 3'd5;
  localparam logic [BEAT_W-1:0] STATUS_WORDS = 3'd4;
  localparam logic [BEAT_W-1:0] CHUNK_WORDS = 3'd5;

  logic            query_ready;
  logic            core_ready;
  logic            rsp_valid;
  rsp_t            rsp;
  logic      [7:0] query_tag;
  cmd_sign_t       sign_ctl;

  logic            first_q = 1'b1;
  `FV_FAILURE_COUNT

  // Queries taken and not yet ended, each numbered by its slot
  logic          [    SLOTS-1:0] sign_q;
  logic          [    SLOTS-1:0] check_q;
  logic          [    SLOTS-1:0] report_q;
  logic          [    SLOTS-1:0] bound_q;
  logic          [    SLOTS-1:0] missed_q;
  logic          [   SLOT_W-1:0] tail_q;
  logic          [   SLOT_W-1:0] retire_q;
  logic          [   SLOT_W-1:0] head;
  logic          [   SLOT_W-1:0] held;
  logic                          have_head;

  // Core answer stream
  logic          [   SLOT_W-1:0] core_q;
  logic                          core_mid_q;
  logic                          core_owned_q;
  logic                          core_exact_q;
  logic          [   BEAT_W-1:0] core_left_q;
  core_rsp_hdr_t                 core_hdr;
  logic                          core_pending;
  logic                          status_header;
  logic                          sign_header;
  logic                          chunk_header;
  logic                          core_word_ok;
  logic                          torn_q;
  logic                          up_q;
  logic                          fell_q;

  // Responses leaving
  logic          [   BEAT_W-1:0] rsp_beat_q;
  pkt_type_e                     rsp_type_q;
  rsp_src_t                      rsp_src_q;
  pkt_hdr_t                      rsp_hdr;
  rsp_src_t                      rsp_src;
  pkt_type_e                     rsp_type;
  logic                          rsp_fire;
  logic                          rsp_final;

  // Events
  logic                          push;
  logic                          core_pop;
  logic                          answer;
  logic                          status_out;
  logic                          drop;
  logic                          quiet_done;
  logic          [          1:0] quiet_q;
  logic                          missed;
  logic                          retire;

  // Counts
  logic          [  COUNT_W-1:0] taken_q;
  logic          [  COUNT_W-1:0] taken_report_q;
  logic          [  COUNT_W-1:0] answered_q;
  logic          [  COUNT_W-1:0] dropped_q;
  logic          [  COUNT_W-1:0] missed_only_q;
  logic          [         15:0] missed_count_q;
  logic          [         15:0] missed_count_d;

  // Outstanding in the unit
  logic          [QUERY_PTR_W:0] unit_count;
  logic          [  COUNT_W-1:0] unit_signs;
  logic          [  COUNT_W-1:0] unit_reports;
  logic                          in_flight;

  // Number every query by its slot, as its tag and signature id
  assign query_tag = 8'(tail_q);

  always_comb begin
    sign_ctl        = '0;
    sign_ctl.check  = query_check_i;
    sign_ctl.report = query_report_i;
    sign_ctl.sig_id = 16'(tail_q);
  end

  ctm_ep_rsp #(
      .EP_ID(EP_ID)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ep_up_i         (ep_up_i),
      .commands_idle_i (commands_idle_i),
      .query_valid_i   (query_valid_i),
      .query_tag_i     (query_tag),
      .query_wrap_i    (1'b0),
      .query_sign_i    (query_sign_i),
      .query_sign_ctl_i(sign_ctl),
      .query_ready_o   (query_ready),
      .clear_i         (clear_i),
      .missed_i        (missed_i),
      .dropped_i       (dropped_i),
      .core_valid_i    (core_valid_i),
      .core_i          (core_i),
      .core_ready_o    (core_ready),
      .rsp_valid_o     (rsp_valid),
      .rsp_o           (rsp),
      .rsp_ready_i     (rsp_ready_i)
  );

  // Start in reset
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // Classify the offered core word against the answers that the core side owes
  assign core_hdr = core_rsp_hdr_t'(core_i.data);
  assign core_pending = core_q != tail_q;
  assign status_header = core_pending && !sign_q[core_q] && !core_i.last &&
      core_hdr.ptype == PKT_STATUS_RSP && core_hdr.tag == 8'(core_q);
  assign sign_header   = core_pending && sign_q[core_q] && !core_i.last &&
      core_hdr.ptype == PKT_SIGN_RSP && core_hdr.tag == 8'(core_q) &&
      core_hdr.code != SIGN_DOMAIN_DOWN;
  assign chunk_header = !core_i.last && core_hdr.ptype == PKT_UNLOAD_DATA;

  always_comb begin
    if (!core_mid_q) begin
      core_word_ok = status_header || sign_header || chunk_header;
    end else if (core_left_q == 3'd1) begin
      core_word_ok = core_i.last;
    end else begin
      core_word_ok = !core_exact_q || !core_i.last;
    end
  end

  // A core reset can tear the words taken at its edge, and the unit sees the domain down one edge
  // later. Any other word answers in command order, no word is offered while the domain is down,
  // and a lost domain stays down two cycles.
  queries_and_signs_only :
  assume property (@(posedge clk_i)
    !query_valid_i || !query_sign_i || query_check_i || query_report_i);
  torn_only_at_loss :
  assume property (@(posedge clk_i) !torn_q || !ep_up_i);
  no_word_while_down :
  assume property (@(posedge clk_i) !core_valid_i || ep_up_i);
  down_two_cycles :
  assume property (@(posedge clk_i) !fell_q || !ep_up_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      torn_q <= 1'b0;
      up_q   <= 1'b0;
      fell_q <= 1'b0;
    end else begin
      torn_q <= core_valid_i && ep_up_i && !core_word_ok;
      up_q   <= ep_up_i;
      fell_q <= up_q && !ep_up_i;
    end
  end

  // Name the events
  assign push = query_valid_i && query_ready;
  assign core_pop = core_valid_i && core_ready;
  assign rsp_fire = rsp_valid && rsp_ready_i;
  assign head = retire_q;
  assign held = tail_q - retire_q;
  assign have_head = held != '0;

  assign rsp_hdr = pkt_hdr_t'(rsp.data);
  assign rsp_src = rsp_src_t'(rsp.data);
  assign rsp_type = (rsp_beat_q == '0) ? rsp_hdr.ptype : rsp_type_q;
  assign rsp_final = rsp_type inside {PKT_STATUS_RSP, PKT_SIGN_RSP};

  assign answer = rsp_fire && rsp.last && rsp_type == PKT_SIGN_RSP;
  assign status_out = rsp_fire && rsp.last && rsp_type == PKT_STATUS_RSP;
  // A completion without REPORT retires its SIGN only if the domain is still up one edge after
  // its last word, because a core reset can tear any word taken at its edge
  assign quiet_done = core_pop && core_mid_q && core_i.last && core_owned_q && ep_up_i &&
      sign_q[core_q] && !report_q[core_q];
  assign drop = quiet_q[1] && ep_up_i;
  assign missed = u_dut.missed_check;
  assign retire = answer || status_out || drop || (missed && !report_q[head]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else begin
      quiet_q <= {quiet_q[0], quiet_done};
    end
  end

  // Follow the queries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q   <= '0;
      retire_q <= '0;
      bound_q  <= '0;
      missed_q <= '0;
    end else begin
      tail_q   <= tail_q + SLOT_W'(push);
      retire_q <= retire_q + SLOT_W'(retire);
      if (!ep_up_i) begin
        bound_q <= '0;
      end
      if (missed) begin
        missed_q[head] <= 1'b1;
      end
      if (push) begin
        bound_q[tail_q]  <= ep_up_i;
        missed_q[tail_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      sign_q[tail_q]   <= query_sign_i;
      check_q[tail_q]  <= query_sign_i && query_check_i;
      report_q[tail_q] <= query_sign_i && query_report_i;
    end
  end

  // Follow the core answer stream. The unit leaves an answer when the domain is lost, but it starts
  // one from a word taken in that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_q       <= '0;
      core_mid_q   <= 1'b0;
      core_owned_q <= 1'b0;
      core_exact_q <= 1'b0;
      core_left_q  <= '0;
    end else begin
      if (!core_mid_q) begin
        core_mid_q <= core_pop && !core_i.last;
      end else if (!ep_up_i || (core_pop && core_i.last)) begin
        core_mid_q <= 1'b0;
      end

      if (!ep_up_i) begin
        core_q <= tail_q + SLOT_W'(push);
      end else if (core_pop && core_mid_q && core_i.last && core_owned_q) begin
        core_q <= core_q + 1'b1;
      end

      if (core_pop && !core_mid_q) begin
        core_owned_q <= status_header || sign_header;
        core_exact_q <= status_header || sign_header;
        core_left_q  <= status_header ? STATUS_WORDS : (sign_header ? 3'd1 : CHUNK_WORDS);
      end else if (core_pop) begin
        core_left_q <= core_left_q - 1'b1;
      end
    end
  end

  // Follow the responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_beat_q <= '0;
      rsp_type_q <= PKT_IDLE;
      rsp_src_q  <= '0;
    end else if (rsp_fire) begin
      rsp_beat_q <= rsp.last ? '0 : rsp_beat_q + 1'b1;
      if (rsp_beat_q == '0) begin
        rsp_type_q <= rsp_hdr.ptype;
      end
      if (rsp_beat_q == BEAT_W'(1)) begin
        rsp_src_q <= rsp_src;
      end
    end
  end

  // Count SIGNs taken and ended
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q        <= '0;
      taken_report_q <= '0;
      answered_q     <= '0;
      dropped_q      <= '0;
      missed_only_q  <= '0;
      missed_count_q <= '0;
    end else begin
      taken_q        <= taken_q + COUNT_W'(push && query_sign_i);
      taken_report_q <= taken_report_q + COUNT_W'(push && query_sign_i && query_report_i);
      answered_q     <= answered_q + COUNT_W'(answer);
      dropped_q      <= dropped_q + COUNT_W'(drop);
      missed_only_q  <= missed_only_q + COUNT_W'(missed && !report_q[head]);
      missed_count_q <= missed_count_d;
    end
  end

  always_comb begin
    missed_count_d = missed_count_q;
    if (clear_i) begin
      missed_count_d = 16'(missed);
    end else if (missed && missed_count_q != '1) begin
      missed_count_d = missed_count_q + 16'd1;
    end
  end

  // Missed checks of the SIGNs ahead of each query, with the CLEARs ahead of it applied
  logic [SLOTS-1:0][15:0] status_count_q;

  // Count a miss for every query behind the missed SIGN, and start a new query at the count as it
  // stands after this cycle. A CLEAR leaves the queries already taken as they are.
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < SLOTS; k++) begin
      if (missed && status_count_q[k] != '1) begin
        status_count_q[k] <= status_count_q[k] + 16'd1;
      end
    end
    if (push) begin
      status_count_q[tail_q] <= missed_count_d;
    end
  end

  // Count what the unit still owns: its query queue, and a final answer that has left it
  always_comb begin
    unit_count   = u_dut.query_count_q;
    unit_signs   = '0;
    unit_reports = '0;
    for (int j = 0; j < QUERIES; j++) begin
      automatic logic [QUERY_PTR_W-1:0] unit_slot = u_dut.query_head_q + QUERY_PTR_W'(j);
      if ((QUERY_PTR_W + 1)'(j) < unit_count && u_dut.query_sign_q[unit_slot]) begin
        unit_signs = unit_signs + 1'b1;
        if (u_dut.query_report_q[unit_slot]) begin
          unit_reports = unit_reports + 1'b1;
        end
      end
    end
    in_flight = rsp_valid && rsp_final && (u_dut.send_local_q || u_dut.send_offered_q);
    if (in_flight && rsp_type == PKT_SIGN_RSP) begin
      unit_signs   = unit_signs + 1'b1;
      unit_reports = unit_reports + 1'b1;
    end
  end

  // Every owned SIGN is answered, dropped on completion or missed, or still owned
  sign_accounting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    taken_q == answered_q + dropped_q + missed_only_q + unit_signs)
    `FV_FAIL
  report_answered_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    taken_report_q == answered_q + unit_reports)
    `FV_FAIL
  nothing_lost_or_made :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    {1'b0, held} == {1'b0, unit_count} + (SLOT_W + 1)'(in_flight))
    `FV_FAIL

  // Each ending belongs to the oldest query
  answer_is_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !answer || (have_head && sign_q[head] && report_q[head] && rsp_src_q.seq == 16'(head) &&
                rsp_beat_q == BEAT_W'(2)))
    `FV_FAIL
  answer_down_once_missed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !answer || !check_q[head] || ((rsp_src_q.code == SIGN_DOMAIN_DOWN) == missed_q[head]))
    `FV_FAIL
  answer_down_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !answer || rsp_src_q.code != SIGN_DOMAIN_DOWN || rsp.data == '0)
    `FV_FAIL
  status_is_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !status_out || (have_head && !sign_q[head] && rsp_src_q.seq == 16'(head)))
    `FV_FAIL
  drop_is_completion :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !drop || (have_head && sign_q[head] && !report_q[head] && bound_q[head] && !missed_q[head]))
    `FV_FAIL
  missed_is_lost_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !missed || (have_head && sign_q[head] && check_q[head] && !bound_q[head] && !missed_q[head]))
    `FV_FAIL
  one_ending_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    3'(answer) + 3'(status_out) + 3'(drop) + 3'(missed) <= 3'd1)
    `FV_FAIL
  known_responses :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !rsp_valid || rsp_type inside {PKT_STATUS_RSP, PKT_SIGN_RSP, PKT_UNLOAD_DATA})
    `FV_FAIL
  missed_count_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.missed_checks_q == missed_count_q)
    `FV_FAIL
  status_reports_command_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !status_out || rsp.data[31:16] == status_count_q[head])
    `FV_FAIL

  // Relate the unit's queue, assembly and output to the harness, which closes the induction
  logic [2:0] unit_state;
  logic       unit_mid;
  logic       unit_send;

  assign unit_state = 3'(u_dut.state_q);
  assign unit_mid   = unit_state inside {UNIT_STATUS, UNIT_CHUNK, UNIT_SKIP, UNIT_SIGN};
  assign unit_send  = unit_state == UNIT_SEND;

  unit_queue_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    unit_count <= (QUERY_PTR_W + 1)'(QUERIES) &&
    u_dut.query_tail_q == u_dut.query_head_q + QUERY_PTR_W'(unit_count))
    `FV_FAIL

  for (genvar j = 0; j < QUERIES; j++) begin : g_slot
    logic [QUERY_PTR_W-1:0] unit_slot;
    logic [     SLOT_W-1:0] slot;

    assign unit_slot = u_dut.query_head_q + QUERY_PTR_W'(j);
    assign slot      = retire_q + SLOT_W'(in_flight) + SLOT_W'(j);

    slot_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (QUERY_PTR_W + 1)'(j) >= unit_count ||
      (sign_q[slot] == u_dut.query_sign_q[unit_slot] &&
       bound_q[slot] == u_dut.query_bound_q[unit_slot] && !missed_q[slot] &&
       !u_dut.query_wrap_q[unit_slot] &&
       u_dut.query_tag_q[unit_slot] == 8'(slot) &&
       (sign_q[slot] || u_dut.query_missed_q[unit_slot] == status_count_q[slot]) &&
       (!sign_q[slot] || ((check_q[slot] || report_q[slot]) &&
                          check_q[slot] == u_dut.query_check_q[unit_slot] &&
                          report_q[slot] == u_dut.query_report_q[unit_slot] &&
                          u_dut.query_id_q[unit_slot] == 16'(slot)))))
      `FV_FAIL
  end

  in_flight_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !in_flight || (have_head && u_dut.send_src_q.seq == 16'(head) &&
                   sign_q[head] == (u_dut.send_type_q == PKT_SIGN_RSP) &&
                   (!sign_q[head] || (report_q[head] &&
                    u_dut.last_idx_q == 3'd2 &&
                    (u_dut.send_src_q.code == SIGN_DOMAIN_DOWN) == u_dut.send_local_q &&
                    (!u_dut.send_local_q || u_dut.buffer_q[2] == '0) &&
                    missed_q[head] == (check_q[head] && u_dut.send_local_q))) &&
                   (sign_q[head] || (!missed_q[head] && u_dut.last_idx_q == 3'd6))))
    `FV_FAIL
  output_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (unit_send || rsp_beat_q == '0) && (!unit_send || rsp_beat_q == u_dut.read_idx_q) &&
    (rsp_beat_q == '0 || (rsp_type_q == u_dut.send_type_q && rsp_valid &&
                          (u_dut.send_offered_q || u_dut.send_local_q) &&
                          rsp_beat_q <= u_dut.last_idx_q)) &&
    (rsp_beat_q < BEAT_W'(2) || rsp_src_q.seq == u_dut.send_src_q.seq &&
                                rsp_src_q.code == u_dut.send_src_q.code))
    `FV_FAIL
  stream_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_mid_q == unit_mid && (!unit_mid || u_dut.read_idx_q == '0) &&
    (!unit_send || u_dut.read_idx_q <= u_dut.last_idx_q))
    `FV_FAIL

  // A torn word is acted on for two cycles, until the lost domain returns the unit to idle
  logic [1:0] torn_age_q;
  logic       settling;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      torn_age_q <= '0;
    end else if (core_pop && ep_up_i && !core_word_ok) begin
      torn_age_q <= 2'd1;
    end else if (torn_age_q == 2'd1) begin
      torn_age_q <= 2'd2;
    end else begin
      torn_age_q <= '0;
    end
  end

  assign settling = torn_age_q != '0;

  torn_word_settles :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    torn_age_q != 2'd3 && (torn_age_q != 2'd1 || torn_q) &&
    (torn_age_q != 2'd2 || (fell_q && (unit_state == UNIT_IDLE ||
                                       (unit_send && (u_dut.send_local_q ||
                                                      (u_dut.send_prev_q &&
                                                       !u_dut.send_offered_q)))))))
    `FV_FAIL

  assembly_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    settling ||
    ((unit_state != UNIT_CHUNK || u_dut.chunk_type_q == PKT_UNLOAD_DATA) &&
     (unit_state != UNIT_SIGN || (have_head && sign_q[head] && bound_q[head] &&
                                  !missed_q[head] && u_dut.sign_code_q != SIGN_DOMAIN_DOWN)) &&
     (unit_state != UNIT_STATUS || (have_head && !sign_q[head] && bound_q[head]))))
    `FV_FAIL
  // The core side owes an answer to exactly the bound queries from core_q on. The head alone can
  // be bound and answered while the unit sends it or checks a completion without REPORT.
  logic              done_head;
  logic [SLOT_W-1:0] core_offset;

  assign done_head   = unit_send && !u_dut.send_local_q && u_dut.send_final_q;
  assign core_offset = core_q - retire_q;

  core_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    settling || (core_offset <= held &&
                 (!(unit_state inside {UNIT_SIGN, UNIT_STATUS}) || (core_owned_q && core_offset == '0)) &&
                 (unit_state != UNIT_CHUNK || !core_owned_q) &&
                 (unit_state != UNIT_SKIP || !core_owned_q) &&
                 (!done_head || core_offset != '0) &&
                 (!unit_send || !u_dut.send_local_q ||
                  (core_offset != '0 && !bound_q[head] && !u_dut.send_final_q))))
    `FV_FAIL

  // A completion without REPORT sits two cycles in the send state, unoffered, while it is checked
  quiet_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    settling ||
    (quiet_q[0] == (unit_send && u_dut.send_silent_q && !u_dut.send_prev_q) &&
     quiet_q[1] == (unit_send && u_dut.send_silent_q && u_dut.send_prev_q) &&
     (!u_dut.send_silent_q || !unit_send || (!u_dut.send_local_q && u_dut.send_final_q &&
                                             !u_dut.send_offered_q))))
    `FV_FAIL

  for (genvar k = 0; k < SLOTS; k++) begin : g_window
    logic [SLOT_W-1:0] slot;
    logic              pending;

    assign slot    = retire_q + SLOT_W'(k);
    assign pending = SLOT_W'(slot - core_q) < SLOT_W'(tail_q - core_q);

    bound_while_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      settling || SLOT_W'(k) >= held ||
      (pending ? bound_q[slot] : (!bound_q[slot] || (k == 0 && done_head))))
      `FV_FAIL
  end

  send_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    settling || !unit_send ||
    (u_dut.send_local_q ? u_dut.send_type_q inside {PKT_STATUS_RSP, PKT_SIGN_RSP} :
     (!u_dut.send_final_q ? u_dut.send_type_q == PKT_UNLOAD_DATA :
      (u_dut.send_type_q inside {PKT_STATUS_RSP, PKT_SIGN_RSP} &&
       (in_flight || (have_head && !missed_q[head] && u_dut.send_src_q.seq == 16'(head) &&
                     sign_q[head] == (u_dut.send_type_q == PKT_SIGN_RSP) &&
                     (!sign_q[head] || (report_q[head] != u_dut.send_silent_q &&
                                        u_dut.last_idx_q == 3'd2 &&
                                        u_dut.send_src_q.code != SIGN_DOMAIN_DOWN)) &&
                     (sign_q[head] || (u_dut.last_idx_q == 3'd6 && !u_dut.send_silent_q))))))))
    `FV_FAIL

  status_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    settling || !unit_send || u_dut.send_type_q != PKT_STATUS_RSP || !have_head ||
    u_dut.buffer_q[6][31:16] == status_count_q[head])
    `FV_FAIL

  // A completion header taken in the cycle before a loss may be torn, so its SIGN must end missed
  logic              cut_take_q;
  logic [SLOT_W-1:0] cut_slot_q;
  logic [ SLOTS-1:0] cut_q;
  logic              cut;

  assign cut = cut_take_q && !ep_up_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_take_q <= 1'b0;
      cut_slot_q <= '0;
      cut_q      <= '0;
    end else begin
      cut_take_q <= core_pop && !core_mid_q && sign_header && !report_q[core_q] && ep_up_i;
      cut_slot_q <= core_q;
      if (cut) begin
        cut_q[cut_slot_q] <= 1'b1;
      end
      if (push) begin
        cut_q[tail_q] <= 1'b0;
      end
    end
  end

  // Cover each ending, and a full queue behind an answer
  answered_by_core :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    answer && check_q[head] && rsp_src_q.code != SIGN_DOMAIN_DOWN);
  answered_down :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answer && missed_q[head]);
  dropped_on_completion :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop);
  missed_unanswered :
  cover property (@(posedge clk_i) disable iff (!rst_ni) missed && !report_q[head]);
  completion_cut :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cut);
  cut_completion_missed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) missed && cut_q[head]);
  full_behind_answer :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    in_flight && rsp_type == PKT_SIGN_RSP && unit_count == (QUERY_PTR_W + 1)'(QUERIES));

endmodule
