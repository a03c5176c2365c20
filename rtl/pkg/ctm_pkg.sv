// Cretonne-TAM package

package ctm_pkg;

  // Sizes
  localparam int unsigned NUM_BRANCHES = 8;
  localparam int unsigned HOPS = 17;
  localparam int unsigned NUM_EP = NUM_BRANCHES * HOPS;
  localparam int unsigned CHANS = 16;
  localparam int unsigned NUM_COMMON = 4;
  localparam int unsigned COMMON_W = 16;
  localparam int unsigned MAX_GROUPS = 8;
  localparam int unsigned GROUP_ID_W = 4;
  localparam int unsigned NUM_GROUP_IDS = 1 << GROUP_ID_W;
  localparam int unsigned EP_ID_W = 8;
  localparam int unsigned MASK_WORDS = 5;
  localparam int unsigned CTL_PKT_MAX = 64;
  localparam int unsigned RSP_MAX = 8;

  typedef logic [31:0] word_t;
  typedef logic [63:0] tp_word_t;
  typedef logic [EP_ID_W-1:0] ep_id_t;
  typedef logic [GROUP_ID_W-1:0] group_id_t;

  // Packet header
  typedef enum logic [3:0] {
    PKT_IDLE        = 4'h0,
    PKT_CFG         = 4'h1,
    PKT_SHIFT       = 4'h2,
    PKT_LAUNCH      = 4'h3,
    PKT_UNLOAD      = 4'h4,
    PKT_STATUS      = 4'h5,
    PKT_WRAP        = 4'h6,
    PKT_SIGN        = 4'h7,
    PKT_CFG_DONE    = 4'h8,
    PKT_STATUS_RSP  = 4'h9,
    PKT_UNLOAD_DATA = 4'hA,
    PKT_WRAP_DATA   = 4'hB,
    PKT_ERROR       = 4'hC,
    PKT_SIGN_RSP    = 4'hD,
    PKT_RLSHIFT     = 4'hE,
    PKT_SYNC        = 4'hF
  } pkt_type_e;

  typedef struct packed {
    pkt_type_e   ptype;
    logic [7:0]  check;
    logic [3:0]  aux;
    logic [15:0] length;
  } pkt_hdr_t;

  // Synchronization sequence, sent by the ATE ahead of a packet so that a hunting framer can
  // find a boundary. Its type field is PKT_SYNC, so no word of it is a valid header.
  localparam word_t SYNC_WORD0 = 32'hF5A5_C33C;
  localparam word_t SYNC_WORD1 = 32'hFA5A_3CC3;
  localparam word_t SYNC_WORD2 = 32'hF0F0_9669;

  // CRC-8, polynomial x^8 + x^2 + x + 1, initial zero, over type, aux and length, MSB first
  function automatic logic [7:0] hdr_check(input logic [3:0] ptype, input logic [3:0] aux,
                                           input logic [15:0] length);
    logic [23:0] bits;
    logic [ 7:0] crc;
    bits = {ptype, aux, length};
    crc  = 8'h00;
    for (int i = 23; i >= 0; i--) begin
      logic feedback;
      feedback = crc[7] ^ bits[i];
      crc = {crc[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
    end
    return crc;
  endfunction

  function automatic word_t make_hdr(input pkt_type_e ptype, input logic [3:0] aux,
                                     input logic [15:0] length);
    return {ptype, hdr_check(ptype, aux, length), aux, length};
  endfunction

  function automatic logic hdr_ok(input word_t word);
    pkt_hdr_t hdr;
    hdr = pkt_hdr_t'(word);
    return hdr.check == hdr_check(hdr.ptype, hdr.aux, hdr.length);
  endfunction

  // CRC-32 of zlib over one word as four little-endian bytes, on the uncomplemented register
  localparam word_t CRC_INIT = 32'hFFFF_FFFF;
  localparam word_t CRC_POLY_REFLECTED = 32'hEDB8_8320;

  function automatic word_t crc32_word(input word_t crc, input word_t data);
    word_t next;
    next = crc;
    for (int i = 0; i < 32; i++) begin
      logic feedback;
      feedback = next[0] ^ data[i];
      next = (next >> 1) ^ (feedback ? CRC_POLY_REFLECTED : 32'h0);
    end
    return next;
  endfunction

  // RLSHIFT payload word 0 and run-length tokens
  localparam int unsigned RL_HISTORY = 32;
  localparam int unsigned RL_DISTANCE_W = $clog2(RL_HISTORY);
  localparam int unsigned RL_COUNT_W = 16;

  typedef struct packed {
    logic [15:0] reserved;
    logic [15:0] expanded_length;
  } rl_word0_t;

  typedef enum logic [1:0] {
    RL_LITERAL = 2'd0,
    RL_REPEAT  = 2'd1
  } rl_op_e;

  typedef struct packed {
    logic [1:0]               op;
    logic [8:0]               reserved;
    logic [RL_DISTANCE_W-1:0] distance_m1;
    logic [RL_COUNT_W-1:0]    count_m1;
  } rl_token_t;

  // CFG payload
  typedef struct packed {
    logic        all_domains;
    logic [22:0] reserved;
    logic [7:0]  addr;
  } cfg_ctl_t;

  typedef enum logic [7:0] {
    REG_TILE_CTL   = 8'h00,
    REG_COMMON1    = 8'h01,
    REG_COMMON2    = 8'h02,
    REG_COMMON3    = 8'h03,
    REG_CLEAR      = 8'h04,
    REG_EP_GROUP   = 8'h10,
    REG_EP_SHAPE   = 8'h11,
    REG_EP_LENGTH  = 8'h12,
    REG_EP_TIMEOUT = 8'h13
  } reg_addr_e;

  function automatic logic reg_is_core(input logic [7:0] addr);
    return addr <= REG_CLEAR;
  endfunction

  typedef struct packed {
    logic [26:0] reserved;
    logic        member;
    group_id_t   group_id;
  } ep_group_t;

  typedef enum logic [1:0] {
    MODE_OFF           = 2'd0,
    MODE_COMPARE       = 2'd1,
    MODE_SIGN          = 2'd2,
    MODE_SIGN_UNMASKED = 2'd3
  } resp_mode_e;

  function automatic logic mode_is_sign(input resp_mode_e mode);
    return mode inside {MODE_SIGN, MODE_SIGN_UNMASKED};
  endfunction

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0]  divider;
    logic        reserved_mode;
    resp_mode_e  mode;
    logic [4:0]  chains;
  } ep_shape_t;

  // SHIFT descriptor, two words per group
  typedef struct packed {
    logic [15:0] words;
    logic [7:0]  frame_words;
    logic        pattern_start;
    logic        pattern_end;
    logic [1:0]  reserved;
    group_id_t   group_id;
  } shift_desc_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [15:0] pattern_id;
  } shift_desc_id_t;

  // LAUNCH payload
  typedef struct packed {
    logic [13:0] reserved;
    logic [1:0]  pulses;
    logic [15:0] groups;
  } launch_t;

  // SIGN payload
  typedef struct packed {
    logic        check;
    logic        report;
    logic [13:0] reserved;
    logic [15:0] groups;
  } sign_ctl_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [15:0] sig_id;
  } sign_id_t;

  // MISR polynomial x^32 + x^22 + x^2 + x + 1, Galois form
  localparam word_t MISR_POLY = 32'h0040_0007;

  // UNLOAD payload
  typedef struct packed {
    logic [7:0]  reserved;
    ep_id_t      ep;
    logic [15:0] cycles;
  } unload_t;

  // WRAP operations
  typedef enum logic [3:0] {
    WOP_RESET    = 4'h0,
    WOP_WIR      = 4'h1,
    WOP_WDR      = 4'h2,
    WOP_UPDATE   = 4'h3,
    WOP_CAPTURE  = 4'h4,
    WOP_TRANSFER = 4'h5
  } wrap_op_e;

  typedef struct packed {
    wrap_op_e    op;
    logic [10:0] reserved;
    logic        wir_select;
    logic [15:0] bits;
  } wrap_op_t;

  // Core wrapper instructions
  localparam int unsigned WIR_W = 4;

  typedef enum logic [WIR_W-1:0] {
    WS_BYPASS = 4'h0,
    WS_EXTEST = 4'h1,
    WS_INTEST = 4'h2,
    WS_SAFE   = 4'h3,
    WS_CLAMP  = 4'h4
  } wrap_instr_e;

  // STATUS payload
  typedef struct packed {
    logic        all_domains;
    logic        root;
    logic [21:0] reserved;
    logic [7:0]  tag;
  } status_ctl_t;

  // Response source word
  localparam ep_id_t SRC_ROOT = 8'hFF;

  typedef struct packed {
    logic [15:0] seq;
    logic [7:0]  code;
    ep_id_t      source;
  } rsp_src_t;

  typedef enum logic [7:0] {
    ERR_HDR_CHECK = 8'h01,
    ERR_CRC       = 8'h02,
    ERR_LENGTH    = 8'h03,
    ERR_TYPE      = 8'h04,
    ERR_CUT       = 8'h05,
    ERR_ENCODING  = 8'h06
  } err_code_e;

  typedef enum logic [7:0] {
    STS_OK          = 8'h00,
    STS_DOMAIN_DOWN = 8'h01
  } sts_code_e;

  typedef enum logic [7:0] {
    SIGN_PASS        = 8'h00,
    SIGN_FAIL        = 8'h01,
    SIGN_VOID        = 8'h02,
    SIGN_DOMAIN_DOWN = 8'h03,
    SIGN_UNCHECKED   = 8'h04
  } sign_code_e;

  // STATUS_RSP data words of an endpoint
  typedef struct packed {
    logic [15:0] fail_count;
    logic [7:0]  void_count;
    logic        reserved;
    logic        void_flag;
    logic        first_is_sign;
    logic        open;
    logic        chain_valid;
    logic        missed;
    logic        down;
    logic        fail;
  } sts_word0_t;

  typedef struct packed {
    logic [15:0] first_cycle;
    logic [15:0] first_pattern;
  } sts_word1_t;

  typedef struct packed {
    logic [15:0] stalls;
    logic [7:0]  failing_signs;
    logic [3:0]  reserved;
    logic [3:0]  first_chan;
  } sts_word2_t;

  typedef struct packed {
    logic [15:0] unchecked;
    logic [15:0] aborts;
  } sts_word3_t;

  typedef struct packed {
    logic [15:0] missed_checks;
    logic [15:0] dropped;
  } sts_word4_t;

  // Network-internal forward lane: one message is sop ... eop
  typedef enum logic [3:0] {
    MSG_CFG    = 4'h1,
    MSG_SHIFT  = 4'h2,
    MSG_LAUNCH = 4'h3,
    MSG_UNLOAD = 4'h4,
    MSG_STATUS = 4'h5,
    MSG_WRAP   = 4'h6,
    MSG_ABORT  = 4'h7,
    MSG_SIGN   = 4'h8
  } msg_type_e;

  typedef struct packed {
    logic  sop;
    logic  eop;
    logic  mask;
    word_t data;
  } fwd_t;

  localparam int unsigned FWD_W = $bits(fwd_t);

  typedef struct packed {
    msg_type_e   mtype;
    logic [3:0]  reserved;
    logic [7:0]  tag;
    logic [15:0] arg;
  } msg_hdr_t;

  typedef struct packed {
    logic        good;
    logic [30:0] reserved;
  } msg_end_t;

  // Framer to sequencer
  typedef enum logic [1:0] {
    FRM_HDR  = 2'd0,
    FRM_DATA = 2'd1,
    FRM_CRC  = 2'd2,
    FRM_ERR  = 2'd3
  } frm_kind_e;

  typedef struct packed {
    frm_kind_e kind;
    logic      good;
    word_t     data;
  } frm_t;

  // Return path: one response is its header word through its last word, without the CRC
  typedef struct packed {
    logic  last;
    word_t data;
  } rsp_t;

  localparam int unsigned RSP_W = $bits(rsp_t);

  // Acknowledgment chain
  typedef struct packed {
    logic [7:0] tag;
    logic       done;
    logic [7:0] missed;
    logic       first_valid;
    ep_id_t     first_missed;
  } ack_t;

  // Combine one endpoint's acknowledgment with the chain behind it
  function automatic ack_t ack_merge(input ack_t own, input ack_t behind);
    ack_t merged;
    merged.tag = own.tag;
    merged.done = own.done && behind.done && (own.tag == behind.tag);
    merged.missed = own.missed + behind.missed;
    merged.first_valid = own.first_valid || behind.first_valid;
    merged.first_missed = own.first_valid ? own.first_missed : behind.first_missed;
    return merged;
  endfunction

  // Core to network response queue: each response starts with this word
  typedef struct packed {
    pkt_type_e   ptype;
    logic        final_chunk;
    logic [10:0] reserved;
    logic [7:0]  code;
    logic [7:0]  tag;
  } core_rsp_hdr_t;

  // Network to core command queue
  typedef enum logic [3:0] {
    CMD_SHIFT   = 4'h0,
    CMD_START   = 4'h1,
    CMD_END     = 4'h2,
    CMD_LAUNCH  = 4'h3,
    CMD_CFG     = 4'h4,
    CMD_STATUS  = 4'h5,
    CMD_UNLOAD  = 4'h6,
    CMD_WRAP    = 4'h7,
    CMD_WDATA   = 4'h8,
    CMD_ABORT   = 4'h9,
    CMD_PACK    = 4'hA,
    CMD_SIGN    = 4'hB,
    CMD_SEXPECT = 4'hC
  } cmd_e;

  typedef struct packed {
    logic [CHANS-1:0] mask;
    logic [CHANS-1:0] expect_bits;
    logic [CHANS-1:0] stim;
  } cmd_shift_t;

  // A group of up to four chains packs four shift cycles into one CMD_PACK entry, and one of up to
  // eight chains packs two. Lane l of each field holds cycle l, so a lane is 16 / lanes bits wide.
  localparam int unsigned MAX_LANES = 4;

  function automatic logic [2:0] shift_lanes(input logic [4:0] chains);
    if (chains <= 5'd4) return 3'd4;
    if (chains <= 5'd8) return 3'd2;
    return 3'd1;
  endfunction

  typedef struct packed {
    logic [15:0] length;
    logic [15:0] pattern_id;
    logic [7:0]  divider;
    logic        reserved_mode;
    resp_mode_e  mode;
    logic [4:0]  chains;
  } cmd_start_t;

  // A SIGN takes a CMD_SIGN entry and the CMD_SEXPECT entry behind it, pushed together
  typedef struct packed {
    logic [29:0] reserved;
    logic        check;
    logic        report;
    logic [15:0] sig_id;
  } cmd_sign_t;

  typedef struct packed {
    logic [15:0] reserved;
    word_t       expected;
  } cmd_sexpect_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0]  tag;
    logic [7:0]  addr;
    logic [15:0] value;
  } cmd_cfg_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0]  divider;
    logic [2:0]  reserved_mode;
    logic [4:0]  chains;
    logic [15:0] cycles;
  } cmd_unload_t;

  // A wrapper operation, with the raw code so that the core side skips unknown codes. Each WRAP
  // packet's last command has final set.
  typedef struct packed {
    logic        final_cmd;
    logic [7:0]  divider;
    logic [3:0]  op;
    logic        wir_select;
    logic [15:0] bits;
  } cmd_wrap_t;

  typedef struct packed {
    logic  final_cmd;
    word_t data;
  } cmd_wdata_t;

  localparam int unsigned CMD_WRAP_W = $bits(cmd_wrap_t);
  localparam int unsigned CMD_WDATA_W = $bits(cmd_wdata_t);

  localparam int unsigned CMD_ARG_W = $bits(cmd_shift_t);

  // The slicer marks the END of a packet that leaves the endpoint's load open. Such a good END is
  // not queued while the load goes on. It sets commit on the next entry that the endpoint queues,
  // and the core side commits the pending results before it executes that entry, so the END costs
  // no pulse slot. Only a queue that has stayed empty gets it as an entry of its own.
  typedef struct packed {
    logic [CMD_ARG_W-3:0] reserved;
    logic                 load_open;
    logic                 good;
  } cmd_end_t;

  typedef struct packed {
    logic                 commit;
    cmd_e                 cmd;
    logic [CMD_ARG_W-1:0] arg;
  } cmd_t;

  localparam int unsigned CMD_W = $bits(cmd_t);

  // Memory-fed host
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned DESC_LEN_W = 24;

  // APB register offsets
  localparam int unsigned APB_ADDR_W = 12;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_HOST_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_DESC_ADDR = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_DESC_LENGTH = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_DESC_PUSH = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_DESC_DONE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_DESC_ERROR = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_DESC_REFUSED = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_WRITE_ERROR = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_BASE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_SIZE = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_WPTR = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_RPTR = 12'h04C;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [DESC_LEN_W-1:0] length;
    logic                  irq;
  } host_desc_t;

  // Branch and hop of an endpoint id
  function automatic int unsigned ep_branch(input int unsigned ep);
    return ep % NUM_BRANCHES;
  endfunction

  function automatic int unsigned ep_hop(input int unsigned ep);
    return ep / NUM_BRANCHES;
  endfunction

endpackage
