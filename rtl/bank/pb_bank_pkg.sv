// Bank internal messages

package pb_bank_pkg;

  import pb_pkg::*;

  // Tag entry and set row
  localparam int RRIP_W = 2;
  localparam logic [RRIP_W-1:0] RRIP_HIT = '0;
  localparam logic [RRIP_W-1:0] RRIP_INSERT = RRIP_W'(2);
  localparam logic [RRIP_W-1:0] RRIP_DISTANT = '1;

  typedef enum logic [1:0] {
    TS_I = 2'd0,
    TS_S = 2'd1,
    TS_E = 2'd2,
    TS_M = 2'd3
  } pb_tag_state_e;

  typedef struct packed {
    pb_tag_state_e state;
    pb_tag_t tag;
    pb_core_vec_t sharers;
    logic owner;
    pb_core_vec_t l1i;
    pb_core_vec_t svb;
    pb_idx_ptr_t idx_ptr;
    logic [RRIP_W-1:0] rrip;
  } pb_tag_entry_t;

  localparam int TAG_ENTRY_W = $bits(pb_tag_entry_t);
  localparam int TAG_CHECK_W = pb_secded_pkg::pb_secded_check_w(TAG_ENTRY_W);

  typedef struct packed {
    logic [TAG_CHECK_W-1:0] check;
    pb_tag_entry_t entry;
  } pb_tag_code_t;

  localparam int TAG_CODE_W = $bits(pb_tag_code_t);
  localparam int TAG_ROW_W = NUM_WAYS * TAG_CODE_W;

  typedef pb_tag_entry_t [NUM_WAYS-1:0] pb_tag_row_t;
  typedef pb_tag_code_t [NUM_WAYS-1:0] pb_tag_code_row_t;

  // Data array: one half per beat, 9 check bits per 64-bit granule
  localparam int DATA_HALF_W = BEAT_W + GRANULES_PER_BEAT * GRANULE_ECC_W;

  typedef logic [DATA_ROW_W-1:0] pb_data_row_t;

  // Output room counters
  localparam int LANE_ROOM_W = $clog2(LANE_DEPTH + 1);
  localparam int LINE_BEATS_W = 2;

  typedef logic [LANE_ROOM_W-1:0] pb_lane_room_t;
  typedef logic [LINE_BEATS_W-1:0] pb_beats_t;

  // A T2 snoop push needs this much room: itself, a same-cycle reservation and a push in T3
  localparam int SNOOP_ROOM_MIN = 4;

  // Output FIFOs of the data pipeline
  localparam int WB_OUT_DEPTH = 2;
  localparam int SNP_OUT_DEPTH = 2;
  localparam int OUT_ROOM_W = 2;

  typedef logic [OUT_ROOM_W-1:0] pb_out_room_t;

  // Where an operation came from
  typedef enum logic [3:0] {
    SRC_FETCH  = 4'd0,
    SRC_DATA   = 4'd1,
    SRC_LOW    = 4'd2,
    SRC_INDEX  = 4'd3,
    SRC_WALK   = 4'd4,
    SRC_SNOOP  = 4'd5,
    SRC_MSHR   = 4'd6,
    SRC_COH    = 4'd7,
    SRC_NOTICE = 4'd8
  } pb_bk_src_e;

  // Arbiter sources: fetch, data and low queues of every core, then the bank's own
  localparam int ARB_CORE_QUEUES = 3 * NUM_CORES;
  localparam int ARB_SRC_INDEX = ARB_CORE_QUEUES;
  localparam int ARB_SRC_WALK = ARB_CORE_QUEUES + 1;
  localparam int ARB_SRC_SNOOP = ARB_CORE_QUEUES + 2;
  localparam int ARB_SRC_MSHR = ARB_CORE_QUEUES + 3;
  localparam int ARB_SRC_COH = ARB_CORE_QUEUES + 4;
  localparam int ARB_SRC_NOTICE = ARB_CORE_QUEUES + 5;
  localparam int ARB_SOURCES = ARB_CORE_QUEUES + 6;

  // L1-I victim notices waiting in each core's share of the notice queue
  localparam int NOTICE_DEPTH = 4;
  localparam int NOTICE_SLOTS = NUM_CORES * NOTICE_DEPTH;

  // A stream's first entries pass older low entries only while those have waited
  // fewer cycles than this since they arrived
  localparam int STREAM_PASS_LIMIT = AGING_LIMIT;

  typedef struct packed {
    pb_bk_src_e kind;
    pb_core_t   core;
  } pb_bk_src_t;

  // Tag pipeline operations; the first thirteen match pb_req_op_e
  typedef enum logic [4:0] {
    BOP_FETCH        = 5'd0,
    BOP_READ_SHARED  = 5'd1,
    BOP_READ_UNIQUE  = 5'd2,
    BOP_UPGRADE      = 5'd3,
    BOP_WRITEBACK    = 5'd4,
    BOP_CBO_CLEAN    = 5'd5,
    BOP_CBO_FLUSH    = 5'd6,
    BOP_CBO_INVAL    = 5'd7,
    BOP_PREFETCH     = 5'd8,
    BOP_LOG_READ     = 5'd9,
    BOP_LOG_WRITE    = 5'd10,
    BOP_INDEX_UPDATE = 5'd11,
    BOP_NOTICE       = 5'd12,
    BOP_SNOOP_SHARED = 5'd13,
    BOP_SNOOP_UNIQUE = 5'd14,
    BOP_WALK_INIT    = 5'd15,
    BOP_WALK_FLUSH   = 5'd16,
    BOP_WALK_CLEAR   = 5'd17,
    BOP_FILL         = 5'd18,
    BOP_CMO_DONE     = 5'd19,
    BOP_COH_DONE     = 5'd20
  } pb_bk_op_e;

  // One operation as issued by the arbiter and carried down the tag pipeline
  typedef struct packed {
    pb_bk_op_e op;
    pb_bk_src_t src;
    pb_core_t core;
    logic [REQ_ID_W-1:0] id;
    pb_line_addr_t addr;
    pb_set_t set;
    pb_way_t way;
    logic demand;
    logic hurry;
    logic svb_hit;
    logic replay;
    pb_bk_op_e req_op;
    pb_fab_state_e fab_state;
    logic answer;
    pb_log_line_t log_line;
    pb_idx_ptr_t idx_ptr;
    pb_mshr_t mshr;
    pb_tracker_t tracker;
    logic data_slot;
    pb_lane_e lane;
    pb_beats_t resv_beats;
  } pb_bk_op_t;

  // Pop or keep the head of the source that issued the operation in T2
  typedef struct packed {
    pb_bk_src_t src;
    logic retry;
    pb_bk_op_e op;
    pb_mshr_t mshr;
    pb_tracker_t tracker;
  } pb_bk_fb_t;

  // A request parked in an MSHR and replayed after the fill
  typedef struct packed {
    pb_bk_op_e op;
    pb_bk_src_t src;
    pb_core_t core;
    logic [REQ_ID_W-1:0] id;
    logic demand;
    logic hurry;
  } pb_bk_waiter_t;

  // MSHR kinds and requests into the arbiter
  typedef enum logic [1:0] {
    MK_DEMAND   = 2'd0,
    MK_PREFETCH = 2'd1,
    MK_MAINT    = 2'd2,
    MK_CMO      = 2'd3
  } pb_bk_mshr_kind_e;

  typedef enum logic [1:0] {
    MREQ_FILL     = 2'd0,
    MREQ_REPLAY   = 2'd1,
    MREQ_CMO_DONE = 2'd2
  } pb_bk_mshr_req_e;

  typedef struct packed {
    pb_bk_mshr_req_e kind;
    pb_mshr_t mshr;
    pb_line_addr_t addr;
    pb_set_t set;
    pb_way_t way;
    pb_fab_state_e fab_state;
    logic answer;
    pb_bk_waiter_t waiter;
  } pb_bk_mshr_req_t;

  // Lookup of one line against the MSHRs and trackers in T2
  typedef struct packed {
    pb_line_addr_t addr;
    pb_set_t set;
    logic skip_mshr_valid;
    pb_mshr_t skip_mshr;
    logic skip_tracker_valid;
    pb_tracker_t skip_tracker;
  } pb_bk_look_t;

  typedef struct packed {
    logic hit;
    pb_mshr_t idx;
    pb_bk_mshr_kind_e kind;
    logic on_read;
    logic on_wb;
    logic can_merge;
    pb_way_mask_t set_ways;
    logic free;
    pb_mshr_t free_idx;
    logic prefetch_ok;
    logic maint_ok;
    logic ack_wait;
    pb_way_mask_t ack_ways;
  } pb_bk_mshr_look_t;

  // MSHR allocation in T2
  typedef struct packed {
    pb_mshr_t idx;
    pb_bk_mshr_kind_e kind;
    pb_line_addr_t addr;
    pb_set_t set;
    pb_way_t way;
    logic reserve;
    logic fab_send;
    pb_fab_req_op_e fab_op;
    logic fab_prefetch;
    logic fill;
    logic answer;
    logic has_waiter;
    pb_bk_waiter_t waiter;
    logic wb_valid;
    pb_line_addr_t wb_addr;
    logic wb_wait;
  } pb_bk_mshr_alloc_t;

  typedef struct packed {
    pb_mshr_t idx;
    pb_bk_waiter_t waiter;
  } pb_bk_mshr_merge_t;

  typedef struct packed {
    pb_mshr_t idx;
    logic pushed;
  } pb_bk_wb_done_t;

  // Trackers
  typedef enum logic [2:0] {
    TK_REQUEST = 3'd0,
    TK_EVICT   = 3'd1,
    TK_CMO     = 3'd2,
    TK_WALK    = 3'd3,
    TK_EXT     = 3'd4
  } pb_bk_trk_kind_e;

  typedef logic [1:0] pb_answer_count_t;

  typedef struct packed {
    logic hit;
    pb_tracker_t idx;
    pb_way_mask_t set_ways;
    logic free;
    pb_tracker_t free_idx;
    logic ext_free;
  } pb_bk_trk_look_t;

  typedef struct packed {
    pb_tracker_t idx;
    pb_bk_trk_kind_e kind;
    pb_line_addr_t addr;
    pb_set_t set;
    pb_way_t way;
    pb_answer_count_t [NUM_CORES-1:0] answers;
    pb_mshr_t mshr;
    logic data_slot;
    pb_bk_op_t op;
  } pb_bk_trk_alloc_t;

  typedef struct packed {
    pb_bk_trk_kind_e kind;
    pb_line_addr_t addr;
    pb_way_t way;
    pb_mshr_t mshr;
    logic has_data;
    pb_core_t data_core;
    pb_bk_op_t op;
  } pb_bk_trk_info_t;

  typedef struct packed {
    pb_tracker_t tracker;
    pb_bk_trk_kind_e kind;
    pb_line_addr_t addr;
    pb_set_t set;
    pb_way_t way;
    logic data_slot;
    pb_bk_op_t op;
  } pb_bk_coh_req_t;

  // Lane reservations, headers and data beats
  typedef struct packed {
    pb_core_t  core;
    pb_lane_e  lane;
    pb_beats_t beats;
  } pb_bk_lane_resv_t;

  typedef struct packed {
    pb_core_t core;
    pb_lane_e lane;
    pb_beats_t resv_beats;
    pb_beats_t beats;
    logic data;
    pb_lane_kind_e kind;
    logic [REQ_ID_W-1:0] id;
    pb_line_addr_t addr;
    pb_tracker_t tracker;
    pb_grant_e grant;
    pb_idx_ptr_t idx_ptr;
    logic log_bad;
  } pb_bk_lane_push_t;

  typedef struct packed {
    pb_core_vec_t inv_i;
    pb_core_vec_t snoop_d;
    pb_snoop_kind_e snoop_d_kind;
    pb_tracker_t tracker;
    pb_line_addr_t addr;
  } pb_bk_snoop_push_t;

  typedef struct packed {
    pb_core_t core;
    pb_lane_e lane;
    pb_beat_data_t data;
    pb_beat_poison_t poison;
    logic log_bad;
  } pb_bk_beat_t;

  // Data pipeline command, issued in T3
  typedef enum logic [1:0] {
    DSRC_ARRAY = 2'd0,
    DSRC_REQ   = 2'd1,
    DSRC_FILL  = 2'd2,
    DSRC_COH   = 2'd3
  } pb_bk_dsrc_e;

  typedef struct packed {
    pb_txn_id_t txn;
    pb_fab_req_op_e op;
    pb_line_addr_t addr;
  } pb_bk_wb_hdr_t;

  typedef struct packed {
    pb_fab_id_t id;
    pb_snoop_src_e src;
    pb_txn_id_t wb_txn;
    logic kept_shared;
    logic cancel_wb;
  } pb_bk_snp_hdr_t;

  typedef struct packed {
    pb_data_row_t row;
    pb_line_addr_t addr;
    pb_core_t core;
    pb_bk_dsrc_e src;
    logic array_read;
    logic array_write;
    pb_mshr_t mshr;
    pb_tracker_t tracker;
    logic to_lane;
    pb_lane_e lane;
    logic log_read;
    logic to_wb;
    pb_bk_wb_hdr_t wb;
    logic to_snp;
    pb_bk_snp_hdr_t snp;
  } pb_bk_dcmd_t;

  // Data array row of a set and way
  function automatic pb_data_row_t pb_bk_data_row(pb_set_t set, pb_way_t way);
    return {set, way};
  endfunction

  // Lane that carries the answer to an operation
  function automatic pb_lane_e pb_bk_resp_lane(pb_bk_op_e op);
    if (op == BOP_FETCH) return LANE_FETCH;
    if (op inside {BOP_PREFETCH, BOP_LOG_READ, BOP_LOG_WRITE}) return LANE_PREFETCH;
    return LANE_DATA;
  endfunction

  // Lane beats to reserve for the answer to an operation
  function automatic pb_beats_t pb_bk_resp_beats(pb_bk_op_e op);
    if (op inside {BOP_FETCH, BOP_READ_SHARED, BOP_READ_UNIQUE, BOP_UPGRADE, BOP_PREFETCH,
                   BOP_LOG_READ}) begin
      return pb_beats_t'(2);
    end
    if (op inside {BOP_WRITEBACK, BOP_CBO_CLEAN, BOP_CBO_FLUSH, BOP_CBO_INVAL, BOP_LOG_WRITE,
                   BOP_CMO_DONE}) begin
      return pb_beats_t'(1);
    end
    return '0;
  endfunction

  // Operations that may touch the data array and so need a data slot
  function automatic logic pb_bk_needs_slot(pb_bk_op_e op);
    return !(op inside {BOP_INDEX_UPDATE, BOP_NOTICE, BOP_WALK_INIT, BOP_WALK_CLEAR, BOP_CMO_DONE});
  endfunction

  // Reads of a line, which may join an MSHR
  function automatic logic pb_bk_is_read(pb_bk_op_e op);
    return op inside {BOP_FETCH, BOP_READ_SHARED, BOP_READ_UNIQUE, BOP_UPGRADE, BOP_PREFETCH};
  endfunction

  // Requests of the cores, which count as accesses
  function automatic logic pb_bk_is_core_op(pb_bk_op_e op);
    return op inside {BOP_FETCH, BOP_READ_SHARED, BOP_READ_UNIQUE, BOP_UPGRADE, BOP_WRITEBACK,
                      BOP_CBO_CLEAN, BOP_CBO_FLUSH, BOP_CBO_INVAL, BOP_PREFETCH};
  endfunction

  // Operations that never read or write a tag row
  function automatic logic pb_bk_tagless(pb_bk_op_e op);
    return op inside {BOP_LOG_READ, BOP_LOG_WRITE, BOP_CMO_DONE};
  endfunction

  // Line address of a tag and set in one bank
  function automatic pb_line_addr_t pb_bk_line(pb_tag_t tag, pb_set_t set, pb_bank_t bank);
    pb_line_addr_t addr;
    addr = '0;
    addr[LINE_ADDR_W-1-:TAG_W] = tag;
    addr[$clog2(NUM_BANKS)+:SET_W] = set;
    for (int index = 0; index < $clog2(NUM_BANKS); index++) begin
      addr[index] = bank[index];
    end
    return addr;
  endfunction

  // Invalid entry that keeps its RRIP value
  function automatic pb_tag_entry_t pb_bk_cleared(logic [RRIP_W-1:0] rrip);
    pb_tag_entry_t entry;
    entry = '0;
    entry.state = TS_I;
    entry.rrip = rrip;
    return entry;
  endfunction

  // Transaction ID of an MSHR slot
  function automatic pb_txn_id_t pb_bk_txn(pb_bank_t bank, pb_mshr_t mshr, pb_txn_slot_e slot);
    pb_txn_id_t txn;
    txn.bank = bank;
    txn.mshr = mshr;
    txn.slot = slot;
    return txn;
  endfunction

endpackage
