package edg_pkg;

  // message set
  localparam int unsigned DATA_W = 512;
  localparam int unsigned MASK_W = 64;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned TAGS = 256;
  localparam int unsigned MAX_OUTSTANDING = 128;
  localparam int unsigned TAGS_SHORT_OUTSTANDING = MAX_OUTSTANDING - MAX_OUTSTANDING / 8;
  localparam int unsigned OUTSTANDING_W = 8;
  localparam int unsigned OPCODE_W = 4;
  localparam int unsigned RECORD_OPCODE_W = 3;
  localparam int unsigned RSP_OPCODE_W = 3;
  localparam int unsigned ERROR_W = 3;
  localparam int unsigned LOAD_CLASS_W = 2;
  localparam int unsigned RSP_CREDIT_MAX = 128;
  localparam int unsigned RSP_CREDIT_W = 8;

  // addresses
  localparam int unsigned HOST_LINE_W = 36;
  localparam int unsigned EXTENT_INDEX_W = 12;
  localparam int unsigned EXTENT_OFFSET_W = 24;
  localparam int unsigned EXTENTS = 4096;
  localparam int unsigned POOL_EXTENT_W = 12;
  localparam int unsigned POOL_LINE_W = 36;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned AXI_ADDR_W = POOL_LINE_W + LINE_OFFSET_W;
  localparam int unsigned CHANNEL_HASH_LOW = 12;
  localparam int unsigned CHANNEL_HASH_HIGH = 24;

  // sizes of the largest build, of which smaller builds use the low entries
  localparam int unsigned MAX_HOSTS = 8;
  localparam int unsigned HOST_ID_W = 3;
  localparam int unsigned MAX_CHANNELS = 4;
  localparam int unsigned CHANNEL_ID_W = 2;
  localparam int unsigned TRACKER_ID_W = 8;
  localparam int unsigned TRACKER_COUNT_W = TRACKER_ID_W + 1;
  localparam int unsigned REQUESTER_ID_W = 4;
  localparam int unsigned SNOOP_ID_W = CHANNEL_ID_W + TRACKER_ID_W;

  // coherent sharing, per host and channel
  localparam int unsigned VICTIM_SLOTS = 2;
  localparam int unsigned VICTIM_COUNT_W = 2;
  localparam int unsigned OWNER_SLOTS = 2;

  // host queues, per host and channel
  localparam int unsigned READ_SHARE = 16;
  localparam int unsigned WRITE_SHARE = 16;
  localparam int unsigned HEADER_DEPTH = READ_SHARE + WRITE_SHARE;
  localparam int unsigned DATA_SLOTS = WRITE_SHARE;
  localparam int unsigned DATA_SLOT_W = 4;
  localparam int unsigned CREDIT_W = 5;
  localparam int unsigned WDATA_W = DATA_W + MASK_W + 1;
  localparam int unsigned ERROR_QUEUE_DEPTH = MAX_OUTSTANDING;
  localparam int unsigned STAGING_DEPTH = 4;

  // time, sequence, extents
  localparam int unsigned TIME_W = 48;
  localparam int unsigned SEQ_W = 24;
  localparam int unsigned EPOCH_COUNT_W = 9;
  localparam int unsigned MAP_WORDS = EXTENTS / 2;
  localparam int unsigned MAP_WORD_W = 32;
  localparam int unsigned REVERSE_WORDS = EXTENTS / 2;

  // qos, rates in lines per cycle as unsigned 4.16 fixed point
  localparam int unsigned RATE_FRAC_W = 16;
  localparam int unsigned RATE_W = 20;
  localparam int unsigned DEPTH_W = 16;
  localparam int unsigned LEVEL_W = 34;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned INFLIGHT_W = 9;
  localparam int unsigned TIMEOUT_W = 20;

  // apb
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // OP_EVICT never passes a port, it names eviction commits inside a channel
  typedef enum logic [OPCODE_W-1:0] {
    OP_RD           = 4'd0,
    OP_WR           = 4'd1,
    OP_WRM          = 4'd2,
    OP_RDS          = 4'd3,
    OP_RDO          = 4'd4,
    OP_WB           = 4'd5,
    OP_EVC          = 4'd6,
    OP_EVICT        = 4'd7,
    OP_SNP_ACK      = 4'd8,
    OP_SNP_DATA_ACK = 4'd9
  } opcode_e;

  typedef enum logic [RSP_OPCODE_W-1:0] {
    RSP_DATA     = 3'd0,
    RSP_CMP      = 3'd1,
    RSP_ERR      = 3'd2,
    RSP_SNP_INV  = 3'd4,
    RSP_SNP_DATA = 3'd5
  } rsp_opcode_e;

  typedef enum logic [1:0] {
    SNOOP_NONE = 2'd0,
    SNOOP_INV  = 2'd1,
    SNOOP_DATA = 2'd2
  } snoop_e;

  typedef enum logic [ERROR_W-1:0] {
    ERR_NONE      = 3'd0,
    ERR_UNMAPPED  = 3'd1,
    ERR_NO_RIGHT  = 3'd2,
    ERR_TRACE     = 3'd3,
    ERR_SLVERR    = 3'd4,
    ERR_DECERR    = 3'd5,
    ERR_NOT_COHERENT = 3'd6
  } error_e;

  typedef enum logic [3:0] {
    FATAL_NONE          = 4'd0,
    FATAL_CREDIT        = 4'd1,
    FATAL_OPCODE        = 4'd2,
    FATAL_TAG_BUSY      = 4'd3,
    FATAL_OUTSTANDING   = 4'd4,
    FATAL_RSP_CREDIT    = 4'd5,
    FATAL_LINK_DOWN     = 4'd6,
    FATAL_RSP_TIMEOUT   = 4'd7,
    FATAL_UNEXPECTED_ANSWER = 4'd8,
    FATAL_ANSWER_KIND   = 4'd9,
    FATAL_SNOOP_TIMEOUT = 4'd10
  } fatal_e;

  typedef enum logic [LOAD_CLASS_W-1:0] {
    LOAD_BELOW_MIN   = 2'd0,
    LOAD_BETWEEN     = 2'd1,
    LOAD_CAPPED      = 2'd2,
    LOAD_BACKPRESSED = 2'd3
  } load_class_e;

  typedef enum logic [1:0] {
    EXT_CMD_NONE    = 2'd0,
    EXT_CMD_ADD     = 2'd1,
    EXT_CMD_RELEASE = 2'd2
  } extent_cmd_e;

  typedef enum logic [2:0] {
    EXT_STATUS_OK            = 3'd0,
    EXT_STATUS_BUSY_MAP      = 3'd1,
    EXT_STATUS_TRACE         = 3'd2,
    EXT_STATUS_NOT_VALID     = 3'd3,
    EXT_STATUS_NO_OWNER      = 3'd4,
    EXT_STATUS_NOT_READY     = 3'd5,
    EXT_STATUS_COHERENT_BUSY = 3'd6
  } extent_status_e;

  // axi constants
  localparam logic [7:0] AXI_LEN_SINGLE = 8'd0;
  localparam logic [2:0] AXI_SIZE_LINE = 3'd6;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // extent map entry, two to a map word
  typedef struct packed {
    logic                     valid;
    logic                     read;
    logic                     write;
    logic                     coherent;
    logic [POOL_EXTENT_W-1:0] pool_extent;
  } extent_entry_t;

  // reverse map entry per pool extent, two to a word
  typedef struct packed {
    logic                      present;
    logic [EXTENT_INDEX_W-1:0] index;
  } reverse_entry_t;

  typedef struct packed {
    logic                     valid;
    logic [POOL_EXTENT_W-1:0] pool_extent;
  } extent_walk_t;

  typedef struct packed {
    logic                      valid;
    logic [EXTENT_INDEX_W-1:0] index;
  } extent_lookup_t;

  // returned two cycles after its lookup
  typedef struct packed {
    extent_entry_t entry;
    logic          epoch;
  } extent_result_t;

  typedef struct packed {
    logic valid;
    logic epoch;
  } epoch_event_t;

  typedef struct packed {
    logic                 valid;
    logic [HOST_ID_W-1:0] host;
    logic                 epoch;
  } epoch_done_t;

  typedef struct packed {
    extent_cmd_e               cmd;
    logic [MAX_HOSTS-1:0]      owners;
    logic [EXTENT_INDEX_W-1:0] index;
    logic [POOL_EXTENT_W-1:0]  pool_extent;
    logic                      read;
    logic                      write;
    logic                      coherent;
  } extent_command_t;

  typedef struct packed {
    logic           busy;
    logic           done;
    extent_status_e status;
  } extent_state_t;

  // channel queue header, lost marks a poison eviction
  typedef struct packed {
    opcode_e                opcode;
    logic [TAG_W-1:0]       tag;
    logic [POOL_LINE_W-1:0] line;
    logic [TIME_W-1:0]      arrival;
    logic [DATA_SLOT_W-1:0] slot;
    logic                   epoch;
    logic                   coherent;
    logic                   lost;
  } header_t;

  // next_same_line is set when the entry behind the head targets the same line
  typedef struct packed {
    logic    valid;
    logic    more;
    logic    next_same_line;
    header_t header;
  } queue_head_t;

  // commit point, one per channel and cycle
  typedef struct packed {
    logic                      valid;
    logic [REQUESTER_ID_W-1:0] requester;
    header_t                   header;
    logic [SEQ_W-1:0]          seq;
    logic                      first_class;
    logic                      strict;
    logic                      logged;
    logic [TRACKER_ID_W-1:0]   entry;
  } grant_t;

  typedef struct packed {
    logic                   valid;
    logic [TRACKER_ID_W-1:0] entry;
    logic [POOL_LINE_W-1:0] line;
  } issue_t;

  typedef struct packed {
    logic                    valid;
    logic [TRACKER_ID_W-1:0] entry;
  } complete_t;

  // completions per channel and cycle: R, B, and a commit that ends without a command of its own
  localparam int unsigned COMPLETE_PORTS = 3;
  localparam int unsigned COMPLETE_R = 0;
  localparam int unsigned COMPLETE_B = 1;
  localparam int unsigned COMPLETE_QUIET = 2;

  // memory commands of one commit inside the tracker
  typedef enum logic [1:0] {
    COMMAND_OWN       = 2'd0,
    COMMAND_WRITEBACK = 2'd1,
    COMMAND_POISON    = 2'd2
  } command_kind_e;

  // owner set reads owner slot slot[0] of the bank, which sits after the data slots
  typedef struct packed {
    logic                   valid;
    logic [HOST_ID_W-1:0]   host;
    logic                   owner;
    logic [DATA_SLOT_W-1:0] slot;
  } wdata_read_t;

  typedef struct packed {
    logic              poison;
    logic [MASK_W-1:0] mask;
    logic [DATA_W-1:0] data;
  } wdata_t;

  typedef struct packed {
    logic              poison;
    logic [DATA_W-1:0] data;
  } rdata_t;

  // what a snoop needs back at the ingress once it has left the port
  typedef struct packed {
    logic expects_data;
    logic owner_slot_valid;
    logic owner_slot;
  } snoop_answer_t;

  // response or snoop toward a host port, the snoop ID's channel is added at the port
  typedef struct packed {
    logic                    valid;
    rsp_opcode_e             opcode;
    logic [TAG_W-1:0]        tag;
    error_e                  error;
    logic                    poison;
    logic [DATA_W-1:0]       data;
    logic [HOST_LINE_W-1:0]  line;
    logic [TRACKER_ID_W-1:0] snoop_entry;
    snoop_answer_t           answer;
  } response_t;

  // snoop that a commit makes ready toward one host
  typedef struct packed {
    logic                    valid;
    logic [TRACKER_ID_W-1:0] entry;
    snoop_e                  kind;
    snoop_answer_t           answer;
  } snoop_t;

  // snoop at the port, toward its host's answer checks
  typedef struct packed {
    logic                    valid;
    logic [CHANNEL_ID_W-1:0] channel;
    logic [TRACKER_ID_W-1:0] entry;
    snoop_answer_t           answer;
  } snoop_sent_t;

  // answer that passed its checks, toward the channel's tracker
  typedef struct packed {
    logic                    valid;
    logic [CHANNEL_ID_W-1:0] channel;
    logic [TRACKER_ID_W-1:0] entry;
    logic                    data;
  } answer_t;

  // snoop plan of one filter lookup, at the end of F3
  typedef struct packed {
    logic                      valid;
    logic [TRACKER_ID_W-1:0]   entry;
    logic                      eviction;
    snoop_e [MAX_HOSTS-1:0]    snoop;
    logic                      owner_valid;
    logic [HOST_ID_W-1:0]      owner;
    logic                      poison;
    logic                      lands;
    logic [EXTENT_INDEX_W-1:0] host_index;
  } filter_plan_t;

  // oldest victim not yet committed
  typedef struct packed {
    logic                   valid;
    logic [POOL_LINE_W-1:0] line;
    logic                   lost;
  } victim_offer_t;

  typedef enum logic [2:0] {
    WALK_NONE    = 3'd0,
    WALK_RELEASE = 3'd1,
    WALK_FATAL   = 3'd2,
    WALK_CAPTURE = 3'd3,
    WALK_REPLAY  = 3'd4
  } walk_reason_e;

  // walk start pulses toward a channel's filter, several may come in one cycle
  typedef struct packed {
    logic                     coherent_release;
    logic [POOL_EXTENT_W-1:0] extent;
    logic [MAX_HOSTS-1:0]     fatal;
    logic                     capture;
    logic                     replay;
  } walk_start_t;

  typedef struct packed {
    logic                 valid;
    walk_reason_e         reason;
    logic [HOST_ID_W-1:0] host;
  } walk_done_t;

  typedef struct packed {
    logic                 busy;
    walk_reason_e         reason;
    logic [HOST_ID_W-1:0] host;
  } walk_status_t;

  // step: a walk step takes F1 in the next cycle, so no lookup is picked in this one
  typedef struct packed {
    logic walking;
    logic step;
  } walk_slot_t;

  // host extent index of a coherent pool extent, copied into every filter at the add
  typedef struct packed {
    logic                      valid;
    logic [POOL_EXTENT_W-1:0]  pool_extent;
    logic [EXTENT_INDEX_W-1:0] index;
  } reverse_write_t;

  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
    error_e           error;
  } error_response_t;

  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
  } tag_release_t;

  // shadowed configuration, per host
  typedef struct packed {
    logic [WEIGHT_W-1:0]                  weight;
    logic [RATE_W-1:0]                    max_rate;
    logic [DEPTH_W-1:0]                   max_depth;
    logic [MAX_CHANNELS-1:0][RATE_W-1:0]  min_rate;
    logic [DEPTH_W-1:0]                   min_depth;
    logic [TRACKER_COUNT_W-1:0]           tracker_reserve;
    logic [TRACKER_COUNT_W-1:0]           tracker_cap;
    logic [CREDIT_W-1:0]                  read_credits;
    logic [CREDIT_W-1:0]                  write_credits;
  } host_config_t;

  typedef struct packed {
    host_config_t [MAX_HOSTS-1:0] host;
    logic [INFLIGHT_W-1:0]        inflight_limit;
    logic [TIMEOUT_W-1:0]         rsp_timeout;
    logic [POOL_EXTENT_W-1:0]     trace_base;
    logic [WEIGHT_W-1:0]          log_weight;
    logic [TRACKER_COUNT_W-1:0]   log_reserve;
    logic [TIMEOUT_W-1:0]         snoop_timeout;
    logic [TRACKER_COUNT_W-1:0]   evict_reserve;
  } config_t;

  // status and events toward the registers
  typedef struct packed {
    logic                     fatal;
    fatal_e                   cause;
    logic                     active;
    logic                     clearing;
    logic [OUTSTANDING_W:0]   outstanding;
  } host_state_t;

  typedef struct packed {
    logic   request;
    logic   response;
    logic   error;
    error_e error_code;
    logic [TAG_W-1:0] error_tag;
  } host_event_t;

  typedef struct packed {
    logic grant;
    logic read_beat;
    logic write_beat;
    logic mem_error;
    logic poison;
  } channel_event_t;

  typedef struct packed {
    logic lookup;
    logic hit;
    logic victim;
    logic eviction;
  } filter_event_t;

  // answers with data taken and poison writes for a lost line, per channel and cycle
  typedef struct packed {
    logic [HOST_ID_W:0] owner_transfers;
    logic               poisoned_line;
  } coherent_event_t;

  // trace records
  localparam int unsigned RECORD_W = 128;
  localparam int unsigned RECORDS_PER_LINE = DATA_W / RECORD_W;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned URGENT_W = 12;
  localparam int unsigned CAUSE_W = 3;
  // a log command carries its ring line index in {slot, tag} of its header
  localparam int unsigned LOG_INDEX_W = DATA_SLOT_W + TAG_W;
  // age a queue head must reach before a grant while capture is armed
  localparam int unsigned CUT_HOLD = 8;

  typedef enum logic [2:0] {
    RECORD_PAD     = 3'd0,
    RECORD_COMMIT  = 3'd1,
    RECORD_GAP     = 3'd2,
    RECORD_START   = 3'd3,
    RECORD_STOP    = 3'd4,
    RECORD_DIVERGE = 3'd5
  } record_kind_e;

  typedef enum logic [CAUSE_W-1:0] {
    TRIGGER_NONE      = 3'd0,
    TRIGGER_HOST      = 3'd1,
    TRIGGER_RANGE     = 3'd2,
    TRIGGER_WINDOW    = 3'd3,
    TRIGGER_IMMEDIATE = 3'd4
  } trigger_cause_e;

  typedef enum logic [CAUSE_W-1:0] {
    STOP_NONE    = 3'd0,
    STOP_WINDOW  = 3'd1,
    STOP_LIMIT   = 3'd2,
    STOP_COMMAND = 3'd3,
    STOP_REGION  = 3'd4
  } stop_cause_e;

  typedef enum logic [CAUSE_W-1:0] {
    DIVERGE_MISMATCH  = 3'd0,
    DIVERGE_TIMEOUT   = 3'd1,
    DIVERGE_GAP       = 3'd2,
    DIVERGE_HOST      = 3'd3,
    DIVERGE_LOG_ERROR = 3'd4
  } divergence_cause_e;

  // one record, bits [127:0] in this order from the top
  typedef struct packed {
    logic [TIME_W-1:0]      timestamp;
    logic [SEQ_W-1:0]       seq;
    logic [POOL_LINE_W-1:0] line;
    logic [TAG_W-1:0]       tag;
    logic [RECORD_OPCODE_W-1:0] opcode;
    logic [HOST_ID_W-1:0]   host;
    logic [CAUSE_W-1:0]     cause;
    record_kind_e           kind;
  } record_t;

  typedef struct packed {
    logic [7:0]              reserved_high;
    logic [POOL_LINE_W-1:0]  observed_line;
    logic [POOL_LINE_W-1:0]  expected_line;
    logic [SEQ_W-1:0]        seq;
    logic [5:0]              reserved_low;
    logic                    observed_valid;
    logic [RECORD_OPCODE_W-1:0] observed_opcode;
    logic [RECORD_OPCODE_W-1:0] expected_opcode;
    logic [HOST_ID_W-1:0]    host;
    logic [CHANNEL_ID_W-1:0] channel;
    divergence_cause_e       cause;
    record_kind_e            kind;
  } divergence_t;

  // trace fields as written, taken by the capture control at the arm
  typedef struct packed {
    logic                   best_effort;
    logic                   host_trigger;
    logic                   range_trigger;
    logic                   window_trigger;
    logic [MAX_HOSTS-1:0]   host_mask;
    logic [POOL_LINE_W-1:0] range_base;
    logic [POOL_LINE_W-1:0] range_limit;
    logic [TIME_W-1:0]      window_start;
    logic [TIME_W-1:0]      window_end;
    logic [COUNT_W-1:0]     record_limit;
    logic [URGENT_W-1:0]    urgent;
  } trace_config_t;

  // register commands, one-cycle pulses in the cycle after the access phase
  typedef struct packed {
    logic arm;
    logic stop;
    logic replay_start;
    logic replay_abort;
  } trace_command_t;

  // capture control toward the ingress units, for the host and range triggers
  typedef struct packed {
    logic                   armed;
    logic                   host_trigger;
    logic                   range_trigger;
    logic [MAX_HOSTS-1:0]   host_mask;
    logic [POOL_LINE_W-1:0] range_base;
    logic [POOL_LINE_W-1:0] range_limit;
  } trace_arm_t;

  // a request that passed decode and matched an armed trigger
  typedef struct packed {
    logic              host;
    logic              range;
    logic [TIME_W-1:0] arrival;
  } trace_trigger_t;

  // capture control toward every channel, the same in every channel in every cycle
  typedef struct packed {
    logic                clear;
    logic                hold_young;
    logic                start;
    logic                stop;
    logic                capturing;
    logic                best_effort;
    logic [CAUSE_W-1:0]  cause;
    logic [TIME_W-1:0]   cut;
    logic [COUNT_W-1:0]  record_limit;
    logic [URGENT_W-1:0] urgent;
  } trace_channel_command_t;

  typedef struct packed {
    logic limit;
    logic region_full;
    logic flushed;
    logic idle;
    logic dropped;
    logic damaged;
  } trace_channel_state_t;

  typedef struct packed {
    logic                  armed;
    logic                  capturing;
    logic                  stopped;
    logic                  refused;
    logic [CAUSE_W-1:0]    stop_cause;
    logic                  lost;
    logic                  damaged;
  } trace_status_t;

  // lowest region line whose spill write failed in the latest capture
  typedef struct packed {
    logic                   valid;
    logic [POOL_LINE_W-1:0] line;
  } trace_damage_t;

  typedef struct packed {
    logic [COUNT_W-1:0] records;
    logic [COUNT_W-1:0] dropped;
    logic [COUNT_W-1:0] spilled;
    trace_damage_t      damage;
  } trace_counters_t;

  // replay control toward every channel
  typedef struct packed {
    logic start;
    logic active;
  } replay_command_t;

  typedef struct packed {
    logic        done;
    logic        diverge;
    divergence_t divergence;
  } replay_channel_state_t;

  typedef struct packed {
    logic active;
    logic diverged;
    logic done;
    logic refused;
  } replay_status_t;

  // log commands toward the tracker and back
  typedef struct packed {
    logic                   valid;
    logic [LOG_INDEX_W-1:0] index;
  } log_wdata_read_t;

  // the response and poison travel as received, the trace logger judges them
  typedef struct packed {
    logic                   valid;
    logic [LOG_INDEX_W-1:0] index;
    logic [1:0]             resp;
    logic                   poison;
    logic [DATA_W-1:0]      data;
  } log_rdata_t;

  // next ring line toward the replay sequencer, failed when its log read failed
  typedef struct packed {
    logic              valid;
    logic              failed;
    logic [DATA_W-1:0] data;
  } log_line_t;

  // opcode classes at the port
  function automatic logic opcode_unknown(input logic [OPCODE_W-1:0] opcode);
    return (opcode == OPCODE_W'(OP_EVICT)) || (opcode > OPCODE_W'(OP_SNP_DATA_ACK));
  endfunction

  function automatic logic opcode_answer(input logic [OPCODE_W-1:0] opcode);
    return (opcode == OPCODE_W'(OP_SNP_ACK)) || (opcode == OPCODE_W'(OP_SNP_DATA_ACK));
  endfunction

  function automatic logic opcode_write_credit(input logic [OPCODE_W-1:0] opcode);
    return (opcode == OPCODE_W'(OP_WR)) || (opcode == OPCODE_W'(OP_WRM)) ||
        (opcode == OPCODE_W'(OP_WB));
  endfunction

  function automatic logic opcode_read_credit(input logic [OPCODE_W-1:0] opcode);
    return (opcode == OPCODE_W'(OP_RD)) || (opcode == OPCODE_W'(OP_RDS)) ||
        (opcode == OPCODE_W'(OP_RDO)) || (opcode == OPCODE_W'(OP_EVC));
  endfunction

  // RDS, RDO, WB and EVC, valid on coherent extents only
  function automatic logic opcode_coherent_only(input logic [OPCODE_W-1:0] opcode);
    return (opcode >= OPCODE_W'(OP_RDS)) && (opcode <= OPCODE_W'(OP_EVC));
  endfunction

  // RDS and RDO reserve a victim slot at their pick
  function automatic logic opcode_caches(input logic [OPCODE_W-1:0] opcode);
    return (opcode == OPCODE_W'(OP_RDS)) || (opcode == OPCODE_W'(OP_RDO));
  endfunction

  // reset EVICT_RESERVE: the victim slots of a channel, 2 x NUM_HOSTS, where TRACKERS / 8 allows
  function automatic int unsigned evict_reserve_reset(input int unsigned trackers,
                                                      input int unsigned hosts);
    int unsigned share;
    share = (2 * hosts < trackers / 8) ? 2 * hosts : trackers / 8;
    return (share > 1) ? share : 1;
  endfunction

  // channel of a pool line, its low bits XOR two higher fields
  function automatic logic [CHANNEL_ID_W-1:0] channel_of(
      input logic [POOL_LINE_W-1:0] pool_line, input int unsigned channel_bits);
    logic [CHANNEL_ID_W-1:0] channel;
    channel = '0;
    for (int unsigned b = 0; b < channel_bits; b++) begin
      channel[b] = pool_line[b] ^ pool_line[CHANNEL_HASH_LOW+b] ^ pool_line[CHANNEL_HASH_HIGH+b];
    end
    return channel;
  endfunction

  function automatic logic [POOL_LINE_W-1:0] channel_line_of(
      input logic [POOL_LINE_W-1:0] pool_line, input int unsigned channel_bits);
    return pool_line >> channel_bits;
  endfunction

  // inverse of the two above
  function automatic logic [POOL_LINE_W-1:0] pool_line_of(
      input logic [CHANNEL_ID_W-1:0] channel, input logic [POOL_LINE_W-1:0] channel_line,
      input int unsigned channel_bits);
    logic [POOL_LINE_W-1:0] pool_line;
    pool_line = channel_line << channel_bits;
    for (int unsigned b = 0; b < channel_bits; b++) begin
      pool_line[b] = channel[b] ^ pool_line[CHANNEL_HASH_LOW+b] ^ pool_line[CHANNEL_HASH_HIGH+b];
    end
    return pool_line;
  endfunction

  // register map, byte offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_INFLIGHT_LIMIT = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] REG_RSP_TIMEOUT = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] REG_TRACE_BASE = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_TIME_LO = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] REG_TIME_HI = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] REG_EXT_OWNERS = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_EXT_ENTRY = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] REG_EXT_CMD = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] REG_EXT_STATUS = 16'h004C;
  localparam logic [APB_ADDR_W-1:0] REG_SNOOP_TIMEOUT = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] REG_EVICT_RESERVE = 16'h0054;
  localparam logic [APB_ADDR_W-1:0] REG_WALK_STATUS = 16'h0058;
  localparam logic [APB_ADDR_W-1:0] REG_SNOOP_TIMEOUTS = 16'h005C;
  localparam logic [APB_ADDR_W-1:0] REG_TRACE_CTRL = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] REG_TRACE_STATUS = 16'h0084;
  localparam logic [APB_ADDR_W-1:0] REG_TRACE_HOST_MASK = 16'h0088;
  localparam logic [APB_ADDR_W-1:0] REG_TRACE_RANGE_BASE_LO = 16'h0090;
  localparam logic [APB_ADDR_W-1:0] REG_TRACE_RANGE_BASE_HI = 16'h0094;
  localparam logic [APB_ADDR_W-1:0] REG_TRACE_RANGE_LIMIT_LO = 16'h0098;
  localparam logic [APB_ADDR_W-1:0] REG_TRACE_RANGE_LIMIT_HI = 16'h009C;
  localparam logic [APB_ADDR_W-1:0] REG_TRACE_WINDOW_START_LO = 16'h00A0;
  localparam logic [APB_ADDR_W-1:0] REG_TRACE_WINDOW_START_HI = 16'h00A4;
  localparam logic [APB_ADDR_W-1:0] REG_TRACE_WINDOW_END_LO = 16'h00A8;
  localparam logic [APB_ADDR_W-1:0] REG_TRACE_WINDOW_END_HI = 16'h00AC;
  localparam logic [APB_ADDR_W-1:0] REG_TRACE_RECORD_LIMIT = 16'h00B0;
  localparam logic [APB_ADDR_W-1:0] REG_TRACE_URGENT = 16'h00B4;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_WEIGHT = 16'h00B8;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_RESERVE = 16'h00BC;
  localparam logic [APB_ADDR_W-1:0] REG_REPLAY_CTRL = 16'h00C0;
  localparam logic [APB_ADDR_W-1:0] REG_REPLAY_STATUS = 16'h00C4;
  localparam logic [APB_ADDR_W-1:0] REG_REPLAY_TIMEOUT = 16'h00C8;
  localparam logic [APB_ADDR_W-1:0] REG_REPLAY_DIV0 = 16'h00D0;
  localparam logic [APB_ADDR_W-1:0] REG_HOST_BASE = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] REG_CHANNEL_BASE = 16'h0400;
  localparam logic [APB_ADDR_W-1:0] REG_CHANNEL_STRIDE = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_FILTER_BASE = 16'h0600;

  // offsets inside a host block
  localparam logic [APB_ADDR_W-1:0] HREG_CTRL = 16'h00;
  localparam logic [APB_ADDR_W-1:0] HREG_WEIGHT = 16'h04;
  localparam logic [APB_ADDR_W-1:0] HREG_MAX_RATE = 16'h08;
  localparam logic [APB_ADDR_W-1:0] HREG_MAX_DEPTH = 16'h0C;
  localparam logic [APB_ADDR_W-1:0] HREG_MIN_DEPTH = 16'h10;
  localparam logic [APB_ADDR_W-1:0] HREG_TRACKER = 16'h14;
  localparam logic [APB_ADDR_W-1:0] HREG_CREDITS = 16'h18;
  localparam logic [APB_ADDR_W-1:0] HREG_STATUS = 16'h1C;
  localparam logic [APB_ADDR_W-1:0] HREG_MIN_RATE = 16'h20;
  localparam logic [APB_ADDR_W-1:0] HREG_ERR_LOG = 16'h30;
  localparam logic [APB_ADDR_W-1:0] HREG_REQ_COUNT = 16'h34;
  localparam logic [APB_ADDR_W-1:0] HREG_RSP_COUNT = 16'h38;
  localparam logic [APB_ADDR_W-1:0] HREG_ERR_COUNT = 16'h3C;

  // offsets inside a channel block
  localparam logic [APB_ADDR_W-1:0] CREG_GRANTS = 16'h00;
  localparam logic [APB_ADDR_W-1:0] CREG_READS = 16'h04;
  localparam logic [APB_ADDR_W-1:0] CREG_WRITES = 16'h08;
  localparam logic [APB_ADDR_W-1:0] CREG_MEM_ERRORS = 16'h0C;
  localparam logic [APB_ADDR_W-1:0] CREG_POISON = 16'h10;
  localparam logic [APB_ADDR_W-1:0] CREG_TRACE_RECORDS = 16'h14;
  localparam logic [APB_ADDR_W-1:0] CREG_TRACE_DROPPED = 16'h18;
  localparam logic [APB_ADDR_W-1:0] CREG_REPLAY_LENGTH = 16'h1C;
  localparam logic [APB_ADDR_W-1:0] CREG_TRACE_SPILLED = 16'h20;
  localparam logic [APB_ADDR_W-1:0] CREG_TRACE_DAMAGED_LO = 16'h24;
  localparam logic [APB_ADDR_W-1:0] CREG_TRACE_DAMAGED_HI = 16'h28;

  // offsets inside a filter block
  localparam logic [APB_ADDR_W-1:0] FREG_LOOKUPS = 16'h00;
  localparam logic [APB_ADDR_W-1:0] FREG_HITS = 16'h04;
  localparam logic [APB_ADDR_W-1:0] FREG_VICTIMS = 16'h08;
  localparam logic [APB_ADDR_W-1:0] FREG_EVICTIONS = 16'h0C;
  localparam logic [APB_ADDR_W-1:0] FREG_SNOOPS = 16'h10;
  localparam logic [APB_ADDR_W-1:0] FREG_OWNER_TRANSFERS = 16'h14;
  localparam logic [APB_ADDR_W-1:0] FREG_POISONED_LINES = 16'h18;

  localparam logic [31:0] ID_VALUE = 32'h4544_4731;

  // interrupt bits
  localparam int unsigned IRQ_EXTENT_DONE = 0;
  localparam int unsigned IRQ_HOST_FATAL = 1;
  localparam int unsigned IRQ_INIT_DONE = 2;
  localparam int unsigned IRQ_MEM_ERROR = 3;
  localparam int unsigned IRQ_TRACE_STOPPED = 4;
  localparam int unsigned IRQ_REPLAY_DIVERGED = 5;
  localparam int unsigned IRQ_REPLAY_DONE = 6;
  localparam int unsigned IRQ_W = 7;

endpackage
