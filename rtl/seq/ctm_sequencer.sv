// Packet sequencer

`include "ctm_assert.svh"

module ctm_sequencer
  import ctm_pkg::*;
#(
    // The core passes the fabric size by the package names
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_BRANCHES = ctm_pkg::NUM_BRANCHES,
    parameter int unsigned HOPS = ctm_pkg::HOPS
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic frm_valid_i,
    input  frm_t frm_i,
    output logic frm_ready_o,

    output logic                              fwd_valid_o,
    output fwd_t                              fwd_o,
    input  logic                              fwd_ready_i,
    output logic [NUM_BRANCHES-1:0][HOPS-1:0] fwd_branch_mask_o,

    output logic       cfg_issue_o,
    output logic [7:0] cfg_tag_o,
    input  logic       cfg_done_i,
    input  ack_t       cfg_result_i,

    output logic rsp_valid_o,
    output rsp_t rsp_o,
    input  logic rsp_ready_i,

    input  logic  [15:0] link_errors_i,
    input  logic  [15:0] header_errors_i,
    input  logic  [15:0] lost_responses_i,
    input  logic  [15:0] overflow_i,
    input  logic         synced_i,
    input  word_t        words_i,
    output word_t        status_o
);

  localparam int unsigned ENDPOINTS = NUM_BRANCHES * HOPS;
  localparam int unsigned BUF_WORDS = CTL_PKT_MAX;
  localparam int unsigned COUNT_W = $clog2(BUF_WORDS + 1);
  localparam int unsigned MASK_BITS = 32 * MASK_WORDS;
  localparam int unsigned RSP_WORDS = 7;
  localparam logic [15:0] CFG_LEN_ALL = 16'd2;
  localparam logic [15:0] CFG_LEN_MASK = 16'(2 + MASK_WORDS);
  localparam logic [15:0] STATUS_LEN_ALL = 16'd1;
  localparam logic [15:0] STATUS_LEN_MASK = 16'(1 + MASK_WORDS);
  localparam logic [15:0] WRAP_LEN_MAX = 16'(CTL_PKT_MAX - 1);
  localparam logic [15:0] SIGN_LEN = 16'd3;
  localparam logic [15:0] ERROR_COUNT_MAX = 16'hFFFF;
  localparam ep_id_t NO_ENDPOINT = 8'hFF;

  `CTM_ASSERT_INIT(mask_fits_words, ENDPOINTS <= MASK_BITS)
  `CTM_ASSERT_INIT(endpoint_ids_fit, ENDPOINTS < 2 ** EP_ID_W)

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_COLLECT,
    ST_DRAIN,
    ST_SHIFT,
    ST_ERROR,
    ST_ISSUE,
    ST_CFG_WAIT,
    ST_CFG_SEND,
    ST_ROOT_RSP
  } state_e;

  typedef enum logic [2:0] {
    CTL_CFG,
    CTL_LAUNCH,
    CTL_UNLOAD,
    CTL_STATUS,
    CTL_WRAP,
    CTL_SIGN
  } ctl_kind_e;

  typedef enum logic [1:0] {
    STEP_HEADER,
    STEP_MASK,
    STEP_BODY
  } step_e;

  state_e state_q, state_d;
  step_e step_q, step_d;
  pkt_hdr_t hdr_q, hdr_d;
  ctl_kind_e kind_q, kind_d;
  logic [COUNT_W-1:0] count_q, count_d;
  logic format_error_q, format_error_d;
  logic [7:0] err_code_q, err_code_d;
  word_t err_word_q, err_word_d;
  logic [COUNT_W-1:0] body_left_q, body_left_d;
  word_t buffer_q[BUF_WORDS];

  logic [15:0] cfg_tag_q, cfg_tag_d;
  logic cfg_busy_q, cfg_busy_d;
  logic cfg_done_seen_q;
  logic [7:0] cfg_addr_q, cfg_addr_d;
  logic [7:0] last_missed_q;
  ep_id_t last_first_q;
  logic last_complete_q;
  logic [15:0] error_count_q, error_count_d;
  logic cfg_issue_q;
  word_t status_q;

  logic out_valid_q;
  fwd_t out_q;
  logic skid_valid_q;
  fwd_t skid_q;
  logic [NUM_BRANCHES-1:0][HOPS-1:0] branch_mask_q;

  logic [RSP_WORDS-1:0] rsp_valid_q;
  logic [RSP_WORDS-1:0] rsp_last_q;
  word_t rsp_word_q[RSP_WORDS];

  logic up_q;
  logic room;
  logic out_take;
  logic push_valid;
  fwd_t push_word;
  logic frm_fire;
  logic buffer_write;
  logic buffer_shift;
  logic rsp_busy;
  logic rsp_take;
  logic rsp_load;
  logic [RSP_WORDS-1:0] rsp_load_last;
  word_t rsp_load_word[RSP_WORDS];

  pkt_hdr_t in_hdr;
  cfg_ctl_t in_cfg_ctl;
  status_ctl_t in_status_ctl;
  logic in_known;
  logic in_length_ok;
  logic shift_ok;
  logic rlshift_ok;
  ctl_kind_e in_kind;
  logic [15:0] next_error_count;
  cfg_ctl_t cfg_ctl;
  status_ctl_t status_ctl;
  launch_t launch;
  unload_t unload;
  sign_ctl_t sign_ctl;
  sign_id_t sign_id;
  msg_hdr_t out_header;
  logic unused_fields;
  logic [ENDPOINTS-1:0] ep_select;
  logic [NUM_BRANCHES-1:0][HOPS-1:0] branch_mask_d;

  assign room = !skid_valid_q;
  assign out_take = out_valid_q && fwd_ready_i;
  assign rsp_busy = rsp_valid_q[0];
  assign rsp_take = rsp_valid_q[0] && rsp_ready_i;

  // Decode the offered header
  assign in_hdr = pkt_hdr_t'(frm_i.data);
  assign in_cfg_ctl = cfg_ctl_t'(frm_i.data);
  assign in_status_ctl = status_ctl_t'(frm_i.data);
  assign shift_ok = (in_hdr.aux != 4'd0) && (in_hdr.aux <= 4'(MAX_GROUPS)) &&
      (in_hdr.length >= {11'd0, in_hdr.aux, 1'b0});

  // An RLSHIFT also carries word 0 ahead of its descriptors
  assign rlshift_ok = (in_hdr.aux != 4'd0) && (in_hdr.aux <= 4'(MAX_GROUPS)) &&
      (in_hdr.length > {11'd0, in_hdr.aux, 1'b0});

  always_comb begin
    in_known = 1'b1;
    in_length_ok = 1'b0;
    in_kind = CTL_WRAP;
    case (in_hdr.ptype)
      PKT_CFG: begin
        in_kind = CTL_CFG;
        in_length_ok = (in_hdr.length == CFG_LEN_ALL) || (in_hdr.length == CFG_LEN_MASK);
      end
      PKT_SHIFT: in_length_ok = shift_ok;
      PKT_RLSHIFT: in_length_ok = rlshift_ok;
      PKT_LAUNCH: begin
        in_kind = CTL_LAUNCH;
        in_length_ok = in_hdr.length == 16'd1;
      end
      PKT_UNLOAD: begin
        in_kind = CTL_UNLOAD;
        in_length_ok = in_hdr.length == 16'd1;
      end
      PKT_STATUS: begin
        in_kind = CTL_STATUS;
        in_length_ok = (in_hdr.length == STATUS_LEN_ALL) || (in_hdr.length == STATUS_LEN_MASK);
      end
      PKT_WRAP: in_length_ok = (in_hdr.length != 16'd0) && (in_hdr.length <= WRAP_LEN_MAX);
      PKT_SIGN: begin
        in_kind = CTL_SIGN;
        in_length_ok = in_hdr.length == SIGN_LEN;
      end
      PKT_IDLE, PKT_CFG_DONE, PKT_STATUS_RSP, PKT_UNLOAD_DATA, PKT_WRAP_DATA, PKT_ERROR,
          PKT_SIGN_RSP, PKT_SYNC:
      in_known = 1'b0;
      default: in_known = 1'b0;
    endcase
  end

  assign next_error_count = (error_count_q == ERROR_COUNT_MAX) ? error_count_q :
      error_count_q + 16'd1;

  // View the buffered payload
  assign cfg_ctl = cfg_ctl_t'(buffer_q[0]);
  assign status_ctl = status_ctl_t'(buffer_q[0]);
  assign launch = launch_t'(buffer_q[0]);
  assign unload = unload_t'(buffer_q[0]);
  assign sign_ctl = sign_ctl_t'(buffer_q[0]);
  assign sign_id = sign_id_t'(buffer_q[1]);
  assign out_header = msg_hdr_t'(out_q.data);

  // Collect the fields that are checked by the endpoints or reserved
  assign unused_fields = ^{
    in_cfg_ctl.reserved,
    in_cfg_ctl.addr,
    in_status_ctl.root,
    in_status_ctl.reserved,
    in_status_ctl.tag,
    cfg_ctl.reserved,
    status_ctl.reserved,
    launch.reserved,
    unload.reserved,
    sign_ctl.reserved,
    sign_id.reserved,
    out_header.reserved,
    out_header.tag,
    out_header.arg
  };

  // Select endpoints, then rewire into branch masks
  for (genvar ep = 0; ep < ENDPOINTS; ep++) begin : g_ep_select
    always_comb begin
      case (kind_q)
        CTL_CFG: ep_select[ep] = cfg_ctl.all_domains || buffer_q[2+ep/32][ep%32];
        CTL_STATUS: ep_select[ep] = status_ctl.all_domains || buffer_q[1+ep/32][ep%32];
        CTL_UNLOAD: ep_select[ep] = unload.ep == ep_id_t'(ep);
        CTL_WRAP: ep_select[ep] = buffer_q[0][EP_ID_W-1:0] == ep_id_t'(ep);
        CTL_LAUNCH, CTL_SIGN: ep_select[ep] = 1'b0;
        default: ep_select[ep] = 1'b0;
      endcase
    end
  end

  for (genvar branch = 0; branch < NUM_BRANCHES; branch++) begin : g_branch
    for (genvar hop = 0; hop < HOPS; hop++) begin : g_hop
      assign branch_mask_d[branch][hop] = ep_select[hop*NUM_BRANCHES+branch];
    end
  end

  // Input acceptance
  always_comb begin
    case (state_q)
      ST_IDLE, ST_SHIFT: frm_ready_o = up_q && room;
      ST_COLLECT, ST_DRAIN: frm_ready_o = up_q;
      ST_ERROR, ST_ISSUE, ST_CFG_WAIT, ST_CFG_SEND, ST_ROOT_RSP: frm_ready_o = 1'b0;
      default: frm_ready_o = 1'b0;
    endcase
  end

  assign frm_fire = frm_valid_i && frm_ready_o;

  // Main control
  always_comb begin
    state_d = state_q;
    step_d = step_q;
    hdr_d = hdr_q;
    kind_d = kind_q;
    count_d = count_q;
    format_error_d = format_error_q;
    err_code_d = err_code_q;
    err_word_d = err_word_q;
    body_left_d = body_left_q;
    cfg_tag_d = cfg_tag_q;
    cfg_busy_d = cfg_busy_q;
    cfg_addr_d = cfg_addr_q;
    error_count_d = error_count_q;
    push_valid = 1'b0;
    push_word = '0;
    buffer_write = 1'b0;
    buffer_shift = 1'b0;
    rsp_load = 1'b0;
    rsp_load_last = '0;
    for (int i = 0; i < RSP_WORDS; i++) rsp_load_word[i] = '0;

    case (state_q)
      ST_IDLE: begin
        if (frm_fire) begin
          hdr_d = in_hdr;
          kind_d = in_kind;
          count_d = '0;
          format_error_d = 1'b0;
          err_word_d = frm_i.data;
          if (frm_i.kind == FRM_ERR) begin
            err_code_d = frm_i.data[7:0];
            state_d = ST_ERROR;
          end else if (frm_i.kind == FRM_HDR) begin
            if (!in_known) begin
              err_code_d = ERR_TYPE;
              state_d = ST_DRAIN;
            end else if (!in_length_ok) begin
              err_code_d = ERR_LENGTH;
              state_d = ST_DRAIN;
            end else if ((in_hdr.ptype == PKT_SHIFT) || (in_hdr.ptype == PKT_RLSHIFT)) begin
              push_valid = 1'b1;
              push_word.sop = 1'b1;
              push_word.data = {MSG_SHIFT, 4'd0, 8'd0, 12'd0, in_hdr.aux};
              state_d = ST_SHIFT;
            end else begin
              state_d = ST_COLLECT;
            end
          end
        end
      end

      ST_COLLECT: begin
        if (frm_fire) begin
          case (frm_i.kind)
            FRM_DATA: begin
              buffer_write = 1'b1;
              count_d = count_q + 1'b1;

              // Check the length against the first payload word
              if (count_q == '0 && kind_q == CTL_CFG) begin
                format_error_d = in_cfg_ctl.all_domains ?
                    (hdr_q.length != CFG_LEN_ALL) : (hdr_q.length != CFG_LEN_MASK);
              end
              if (count_q == '0 && kind_q == CTL_STATUS) begin
                format_error_d = in_status_ctl.all_domains ?
                    (hdr_q.length != STATUS_LEN_ALL) : (hdr_q.length != STATUS_LEN_MASK);
              end
            end
            FRM_CRC: begin
              if (frm_i.good && !format_error_q) begin
                step_d  = STEP_HEADER;
                state_d = ST_ISSUE;
              end else begin
                err_code_d = frm_i.good ? ERR_LENGTH : ERR_CRC;
                state_d = ST_ERROR;
              end
            end
            FRM_ERR: begin
              err_code_d = frm_i.data[7:0];
              state_d = ST_ERROR;
            end
            FRM_HDR: ;
          endcase
        end
      end

      ST_DRAIN: begin
        if (frm_fire) begin
          if (frm_i.kind == FRM_CRC) begin
            if (!frm_i.good) err_code_d = ERR_CRC;
            state_d = ST_ERROR;
          end else if (frm_i.kind == FRM_ERR) begin
            err_code_d = frm_i.data[7:0];
            state_d = ST_ERROR;
          end
        end
      end

      // Pass the SHIFT payload through and close it with END
      ST_SHIFT: begin
        if (frm_fire) begin
          push_valid = 1'b1;
          case (frm_i.kind)
            FRM_CRC: begin
              push_word.eop = 1'b1;
              push_word.data[31] = frm_i.good;
              if (!frm_i.good) begin
                err_code_d = ERR_CRC;
                state_d = ST_ERROR;
              end else begin
                state_d = ST_IDLE;
              end
            end
            FRM_ERR: begin
              push_word.eop = 1'b1;
              err_code_d = frm_i.data[7:0];
              state_d = ST_ERROR;
            end
            FRM_HDR, FRM_DATA: push_word.data = frm_i.data;
          endcase
        end
      end

      // Report the discarded packet, then abort every endpoint
      ST_ERROR: begin
        if (room && !rsp_busy) begin
          push_valid = 1'b1;
          push_word.sop = 1'b1;
          push_word.eop = 1'b1;
          push_word.data = {MSG_ABORT, 28'd0};
          error_count_d = next_error_count;
          rsp_load = 1'b1;
          rsp_load_word[0] = make_hdr(PKT_ERROR, 4'd0, 16'd2);
          rsp_load_word[1] = {next_error_count, err_code_q, SRC_ROOT};
          rsp_load_word[2] = err_word_q;
          rsp_load_last[2] = 1'b1;
          state_d = ST_IDLE;
        end
      end

      ST_ISSUE: begin
        if (room) begin
          push_valid = 1'b1;
          case (step_q)
            STEP_HEADER: begin
              push_word.sop = 1'b1;
              step_d = STEP_MASK;
              case (kind_q)
                CTL_CFG: begin
                  cfg_tag_d = cfg_tag_q + 16'd1;
                  push_word.data = {MSG_CFG, 4'd0, cfg_tag_d[7:0], 8'd0, cfg_ctl.addr};
                  cfg_busy_d = 1'b1;
                  cfg_addr_d = cfg_ctl.addr;
                end
                CTL_LAUNCH: begin
                  push_word.eop = 1'b1;
                  push_word.data = {MSG_LAUNCH, 4'd0, 6'd0, launch.pulses, launch.groups};
                  state_d = ST_IDLE;
                end

                // SIGN has no mask word, so its two body words follow the header
                CTL_SIGN: begin
                  push_word.data = {
                    MSG_SIGN, 4'd0, sign_ctl.check, sign_ctl.report, 6'd0, sign_ctl.groups
                  };
                  step_d = STEP_BODY;
                  body_left_d = COUNT_W'(2);
                end
                CTL_UNLOAD: push_word.data = {MSG_UNLOAD, 4'd0, 8'd0, unload.cycles};
                CTL_STATUS: push_word.data = {MSG_STATUS, 4'd0, status_ctl.tag, 16'd0};
                CTL_WRAP: push_word.data = {MSG_WRAP, 4'd0, 8'd0, hdr_q.length - 16'd1};
                default: ;
              endcase
            end

            STEP_MASK: begin
              push_word.mask = 1'b1;
              step_d = STEP_BODY;
              body_left_d = hdr_q.length[COUNT_W-1:0] - 1'b1;
              case (kind_q)
                CTL_CFG:  ;
                CTL_STATUS: begin
                  push_word.eop = 1'b1;
                  state_d = status_ctl.root ? ST_ROOT_RSP : ST_IDLE;
                end
                CTL_WRAP: begin
                  push_word.eop = hdr_q.length == 16'd1;
                  if (hdr_q.length == 16'd1) state_d = ST_IDLE;
                end
                CTL_LAUNCH, CTL_UNLOAD: begin
                  push_word.eop = 1'b1;
                  state_d = ST_IDLE;
                end
                CTL_SIGN: ;
                default:  ;
              endcase
            end

            // Send the CFG value, or the WRAP or SIGN words one by one
            STEP_BODY: begin
              push_word.data = buffer_q[1];
              if (kind_q == CTL_SIGN && body_left_q == COUNT_W'(2)) begin
                push_word.data = {16'd0, sign_id.sig_id};
              end
              if (kind_q == CTL_CFG) begin
                push_word.eop = 1'b1;
                state_d = ST_CFG_WAIT;
              end else begin
                buffer_shift  = 1'b1;
                body_left_d   = body_left_q - 1'b1;
                push_word.eop = body_left_q == COUNT_W'(1);
                if (body_left_q == COUNT_W'(1)) state_d = ST_IDLE;
              end
            end

            default: state_d = ST_IDLE;
          endcase
        end
      end

      // Hold the stream until the write completes
      ST_CFG_WAIT: begin
        if (cfg_done_seen_q && !rsp_busy) begin
          rsp_load = 1'b1;
          rsp_load_word[0] = make_hdr(PKT_CFG_DONE, 4'd0, 16'd2);
          rsp_load_word[1] = {cfg_tag_q, 7'd0, !last_complete_q, SRC_ROOT};
          rsp_load_word[2] = {8'd0, cfg_addr_q, last_first_q, last_missed_q};
          rsp_load_last[2] = 1'b1;
          state_d = ST_CFG_SEND;
        end
      end

      // Release the stream once the egress holds CFG_DONE, so no later response can pass it
      ST_CFG_SEND: begin
        if (!rsp_busy) begin
          cfg_busy_d = 1'b0;
          state_d = ST_IDLE;
        end
      end

      ST_ROOT_RSP: begin
        if (!rsp_busy) begin
          rsp_load = 1'b1;
          rsp_load_word[0] = make_hdr(PKT_STATUS_RSP, 4'd0, 16'd6);
          rsp_load_word[1] = {8'd0, status_ctl.tag, STS_OK, SRC_ROOT};
          rsp_load_word[2] = {link_errors_i, error_count_q};
          rsp_load_word[3] = {header_errors_i, lost_responses_i};
          rsp_load_word[4] = {overflow_i, 8'd0, cfg_tag_q[7:0]};
          rsp_load_word[5] = {15'd0, last_complete_q, last_first_q, last_missed_q};
          rsp_load_word[6] = words_i;
          rsp_load_last[6] = 1'b1;
          state_d = ST_IDLE;
        end
      end

      default: state_d = ST_IDLE;
    endcase
  end

  // Control registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q <= 1'b0;
      state_q <= ST_IDLE;
      step_q <= STEP_HEADER;
      hdr_q <= '0;
      kind_q <= CTL_CFG;
      count_q <= '0;
      format_error_q <= 1'b0;
      err_code_q <= '0;
      err_word_q <= '0;
      body_left_q <= '0;
      cfg_tag_q <= '0;
      cfg_busy_q <= 1'b0;
      cfg_addr_q <= '0;
      error_count_q <= '0;
    end else begin
      up_q <= 1'b1;
      state_q <= state_d;
      step_q <= step_d;
      hdr_q <= hdr_d;
      kind_q <= kind_d;
      count_q <= count_d;
      format_error_q <= format_error_d;
      err_code_q <= err_code_d;
      err_word_q <= err_word_d;
      body_left_q <= body_left_d;
      cfg_tag_q <= cfg_tag_d;
      cfg_busy_q <= cfg_busy_d;
      cfg_addr_q <= cfg_addr_d;
      error_count_q <= error_count_d;
    end
  end

  // Packet buffer
  for (genvar i = 0; i < BUF_WORDS; i++) begin : g_buffer
    word_t shift_in;

    if (i == BUF_WORDS - 1) begin : g_top
      assign shift_in = '0;
    end else begin : g_inner
      assign shift_in = buffer_q[i+1];
    end

    always_ff @(posedge clk_i) begin
      if (buffer_shift) begin
        buffer_q[i] <= shift_in;
      end else if (buffer_write && (count_q == COUNT_W'(i))) begin
        buffer_q[i] <= frm_i.data;
      end
    end
  end

  // Capture the write result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_done_seen_q <= 1'b0;
      last_missed_q <= '0;
      last_first_q <= NO_ENDPOINT;
      last_complete_q <= 1'b1;
      cfg_issue_q <= 1'b0;
    end else begin
      if (cfg_done_i) begin
        cfg_done_seen_q <= 1'b1;
        last_missed_q <= cfg_result_i.missed;
        last_first_q <= cfg_result_i.first_valid ? cfg_result_i.first_missed : NO_ENDPOINT;
        last_complete_q <= cfg_result_i.done && (cfg_result_i.missed == '0);
      end else if (state_q == ST_ISSUE && step_q == STEP_HEADER && kind_q == CTL_CFG) begin
        cfg_done_seen_q <= 1'b0;
      end
      cfg_issue_q <= out_take && out_q.sop && (out_header.mtype == MSG_CFG);
    end
  end

  // Forward output with skid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
      skid_valid_q <= 1'b0;
      skid_q <= '0;
      branch_mask_q <= '0;
    end else begin
      if (skid_valid_q) begin
        if (out_take) begin
          out_q <= skid_q;
          skid_valid_q <= 1'b0;
        end
      end else if (push_valid) begin
        if (!out_valid_q || out_take) begin
          out_valid_q <= 1'b1;
          out_q <= push_word;
        end else begin
          skid_valid_q <= 1'b1;
          skid_q <= push_word;
        end
      end else if (out_take) begin
        out_valid_q <= 1'b0;
      end

      // Only one mask word can be in the output stage, because a header always separates two
      if (push_valid && push_word.mask) branch_mask_q <= branch_mask_d;
    end
  end

  // Response shift register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      rsp_last_q  <= '0;
      for (int i = 0; i < RSP_WORDS; i++) rsp_word_q[i] <= '0;
    end else if (rsp_load) begin
      for (int i = 0; i < RSP_WORDS; i++) begin
        rsp_valid_q[i] <= (rsp_load_last >> i) != '0;
        rsp_last_q[i]  <= rsp_load_last[i];
        rsp_word_q[i]  <= rsp_load_word[i];
      end
    end else if (rsp_take) begin
      rsp_valid_q <= rsp_valid_q >> 1;
      rsp_last_q  <= rsp_last_q >> 1;
      for (int i = 0; i + 1 < RSP_WORDS; i++) rsp_word_q[i] <= rsp_word_q[i+1];
      rsp_word_q[RSP_WORDS-1] <= '0;
    end
  end

  // Status summary
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= '0;
      status_q[0] <= synced_i;
      status_q[1] <= cfg_busy_q;
      status_q[15:8] <= error_count_q[7:0];
      status_q[23:16] <= link_errors_i[7:0];
      status_q[31:24] <= lost_responses_i[7:0];
    end
  end

  assign fwd_valid_o = out_valid_q;
  assign fwd_o = out_q;
  assign fwd_branch_mask_o = branch_mask_q;
  assign cfg_issue_o = cfg_issue_q;
  assign cfg_tag_o = cfg_tag_q[7:0];
  assign rsp_valid_o = rsp_valid_q[0];
  assign rsp_o = '{last: rsp_last_q[0], data: rsp_word_q[0]};
  assign status_o = status_q;

  // Handshakes
  `CTM_ASSERT(fwd_hold, clk_i, rst_ni, fwd_valid_o && !fwd_ready_i |=> fwd_valid_o && $stable(fwd_o
                                                                                                 ))
  `CTM_ASSERT(mask_hold, clk_i, rst_ni, fwd_valid_o && fwd_o.mask && !fwd_ready_i |=> $stable
                                        (fwd_branch_mask_o))
  `CTM_ASSERT(rsp_hold, clk_i, rst_ni, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o
                                                                                                 ))
  `CTM_ASSERT(frm_hold, clk_i, rst_ni, frm_valid_i && !frm_ready_o |=> frm_valid_i && $stable(frm_i
                                                                                                 ))

  // Framer stream order
  `CTM_ASSERT(no_payload_at_boundary, clk_i, rst_ni,
              frm_valid_i && state_q == ST_IDLE |-> frm_i.kind inside {FRM_HDR, FRM_ERR})
  `CTM_ASSERT(
      no_header_in_packet, clk_i, rst_ni,
      frm_valid_i && state_q inside {ST_COLLECT, ST_DRAIN, ST_SHIFT} |-> frm_i.kind != FRM_HDR)
  `CTM_ASSERT(
      collect_within_length, clk_i, rst_ni,
      frm_fire && state_q == ST_COLLECT && frm_i.kind == FRM_DATA |-> 16'(count_q) < hdr_q.length)

  // Internal invariants
  `CTM_ASSERT(push_needs_room, clk_i, rst_ni, push_valid |-> room)
  `CTM_ASSERT(skid_only_behind_output, clk_i, rst_ni, skid_valid_q |-> out_valid_q)
  `CTM_ASSERT(rsp_load_when_free, clk_i, rst_ni, rsp_load |-> !rsp_busy)
  `CTM_ASSERT(done_only_for_write, clk_i, rst_ni, cfg_done_i |-> cfg_busy_q)
  `CTM_ASSERT(done_for_issued_tag, clk_i, rst_ni,
              cfg_done_i |-> cfg_result_i.done && cfg_result_i.tag == cfg_tag_q[7:0])
  `CTM_ASSERT(
      one_write_at_a_time, clk_i, rst_ni,
      cfg_busy_q |-> !(push_valid && push_word.sop && state_q == ST_ISSUE && kind_q == CTL_CFG))
  `CTM_ASSERT(write_tag_steps_by_one, clk_i, rst_ni, $changed(cfg_tag_q) |-> cfg_tag_q == $past
                                                     (cfg_tag_q) + 16'd1)
  `CTM_ASSERT(response_fits, clk_i, rst_ni, rsp_load |-> rsp_load_last != '0)
  `CTM_ASSERT(sign_without_mask, clk_i, rst_ni,
              push_valid && state_q == ST_ISSUE && kind_q == CTL_SIGN |-> !push_word.mask)
  `CTM_ASSERT(
      sign_two_body_words, clk_i, rst_ni,
      state_q == ST_ISSUE && step_q == STEP_BODY && kind_q == CTL_SIGN |-> body_left_q == COUNT_W'(1) || body_left_q == COUNT_W'(2))

  `CTM_COVER(shift_streams, clk_i, rst_ni, state_q == ST_SHIFT && frm_fire && out_take)
  `CTM_COVER(skid_used, clk_i, rst_ni, skid_valid_q)
  `CTM_COVER(sign_issued, clk_i, rst_ni,
             push_valid && push_word.eop && state_q == ST_ISSUE && kind_q == CTL_SIGN)

endmodule
