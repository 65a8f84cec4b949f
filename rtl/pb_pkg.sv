// Phobos-L2 shared definitions

package pb_pkg;

  // Build configuration
`ifdef PB_CFG_SMALL
  localparam int NUM_BANKS = 2;
  localparam int SETS_PER_BANK = 256;
`else
  localparam int NUM_BANKS = 8;
  localparam int SETS_PER_BANK = 512;
`endif

  // Geometry
  localparam int NUM_CORES = 4;
  localparam int NUM_WAYS = 16;
  localparam int PADDR_W = 46;
  localparam int LINE_OFFSET_W = 6;
  localparam int LINE_ADDR_W = PADDR_W - LINE_OFFSET_W;
  localparam int BEAT_W = 256;
  localparam int BEATS_PER_LINE = 2;
  localparam int LINE_W = BEAT_W * BEATS_PER_LINE;
  localparam int GRANULE_W = 64;
  localparam int GRANULES_PER_BEAT = BEAT_W / GRANULE_W;
  localparam int GRANULES_PER_LINE = LINE_W / GRANULE_W;
  // One check bit above the SECDED minimum, so that poison survives one more flipped bit
  localparam int GRANULE_ECC_W = 9;

  localparam int CORE_W = $clog2(NUM_CORES);
  localparam int BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam int SET_W = $clog2(SETS_PER_BANK);
  localparam int WAY_W = $clog2(NUM_WAYS);
  localparam int TAG_W = LINE_ADDR_W - $clog2(NUM_BANKS) - SET_W;
  localparam int BANK_LINES = SETS_PER_BANK * NUM_WAYS;
  localparam int DATA_ROW_W = $clog2(BANK_LINES);

  // Fabric misses, trackers and writeback buffer
  localparam int MSHRS_PER_BANK = 8;
  localparam int MSHR_W = $clog2(MSHRS_PER_BANK);
  localparam int MSHR_PREFETCH_MAX = 4;
  localparam int MSHR_MAINT_MAX = 2;
  localparam int CORE_TRACKERS = 4;
  localparam int TRACKERS_PER_BANK = CORE_TRACKERS + 1;
  localparam int TRACKER_W = $clog2(TRACKERS_PER_BANK);
  localparam int EXT_TRACKER = CORE_TRACKERS;
  localparam int WB_LINES = 32;
  localparam int WB_W = $clog2(WB_LINES);

  // Streaming
  localparam int SVB_BLOCKS = 32;
  localparam int SVB_W = $clog2(SVB_BLOCKS);
  localparam int STREAMS = 4;
  localparam int STREAM_W = $clog2(STREAMS);
  localparam int STREAM_GEN_W = 2;
  localparam int BLOCKS_AHEAD = 4;
  localparam int AGING_LIMIT = 64;
  localparam int STREAM_FIFO_DEPTH = 16;
  localparam int ISIDE_QUEUE_DEPTH = 4;
  localparam int INDEX_CORE_QUEUE_DEPTH = 8;

  // Logs
  localparam int LOG_WAYS_MAX = 2;
  localparam int LOG_ENTRIES_PER_LINE = 12;
  localparam int LOG_ENTRY_W = LINE_ADDR_W + 1;
  localparam int LOG_SLOT_W = 4;
  localparam int LOG_LINE_NUM_W = 13;
  localparam int LOG_LINES_MAX = LOG_WAYS_MAX * NUM_BANKS * SETS_PER_BANK;
  localparam int LOG_COUNT_W = LOG_LINE_NUM_W + 1;
  localparam int IDX_PTR_W = LOG_LINE_NUM_W + LOG_SLOT_W;
  localparam int LOG_CORE_LSB = LOG_ENTRIES_PER_LINE * LOG_ENTRY_W;
  localparam int LOG_LAP_BIT = LOG_CORE_LSB + CORE_W;

  // Request identifiers and credits
  localparam int FETCH_ID_W = 5;
  localparam int DATA_ID_W = 5;
  localparam int REQ_ID_W = 9;
  localparam int FETCH_CREDITS = 8;
  localparam int DATA_CREDITS = 8;
  localparam int SNOOP_CREDITS = 4;
  localparam int FAB_ID_W = 8;
  localparam int SNOOP_TAG_W = BANK_W + TRACKER_W;

  // Bank input queues
  localparam int FETCH_QUEUE_DEPTH = 4;
  localparam int DATA_QUEUE_DEPTH = 4;
  localparam int LOW_QUEUE_DEPTH = 4;
  localparam int INDEX_QUEUE_DEPTH = 4;
  localparam int WALK_QUEUE_DEPTH = 2;
  localparam int EXT_SNOOP_QUEUE_DEPTH = 2;
  localparam int MSHR_WAITERS = 4;
  localparam int LANE_DEPTH = 8;

  // Top-level error sources besides the banks: the fabric interface
  localparam int NUM_TOP_ERR = 1;

  // APB
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // Field types
  typedef logic [LINE_ADDR_W-1:0] pb_line_addr_t;
  typedef logic [CORE_W-1:0] pb_core_t;
  typedef logic [BANK_W-1:0] pb_bank_t;
  typedef logic [SET_W-1:0] pb_set_t;
  typedef logic [WAY_W-1:0] pb_way_t;
  typedef logic [TAG_W-1:0] pb_tag_t;
  typedef logic [NUM_WAYS-1:0] pb_way_mask_t;
  typedef logic [NUM_CORES-1:0] pb_core_vec_t;
  typedef logic [MSHR_W-1:0] pb_mshr_t;
  typedef logic [TRACKER_W-1:0] pb_tracker_t;
  typedef logic [BEAT_W-1:0] pb_beat_data_t;
  typedef logic [GRANULES_PER_BEAT-1:0] pb_beat_poison_t;
  typedef logic [LOG_LINE_NUM_W-1:0] pb_log_line_t;
  typedef logic [LOG_SLOT_W-1:0] pb_log_slot_t;
  typedef logic [FAB_ID_W-1:0] pb_fab_id_t;
  typedef logic [SNOOP_TAG_W-1:0] pb_snoop_tag_t;

  typedef struct packed {
    logic [LINE_W-1:0] data;
    logic [GRANULES_PER_LINE-1:0] poison;
  } pb_line_t;

  // Index pointer kept in every tag entry
  typedef struct packed {
    logic valid;
    pb_log_line_t line;
    pb_log_slot_t slot;
  } pb_idx_ptr_t;

  typedef struct packed {
    pb_line_addr_t addr;
    logic svb_hit;
  } pb_log_entry_t;

  // Address interleave
  function automatic pb_bank_t pb_addr_bank(pb_line_addr_t addr);
    if (NUM_BANKS == 1) return '0;
    return pb_bank_t'(addr[$clog2(NUM_BANKS)-1:0]);
  endfunction

  function automatic pb_set_t pb_addr_set(pb_line_addr_t addr);
    return addr[$clog2(NUM_BANKS)+:SET_W];
  endfunction

  function automatic pb_tag_t pb_addr_tag(pb_line_addr_t addr);
    return addr[LINE_ADDR_W-1-:TAG_W];
  endfunction

  // Log line placement: bank, set and way of a log line number
  function automatic pb_bank_t pb_log_bank(pb_log_line_t line);
    if (NUM_BANKS == 1) return '0;
    return pb_bank_t'(line[$clog2(NUM_BANKS)-1:0]);
  endfunction

  function automatic pb_set_t pb_log_set(pb_log_line_t line);
    return line[$clog2(NUM_BANKS)+:SET_W];
  endfunction

  function automatic pb_way_t pb_log_way(pb_log_line_t line);
    return pb_way_t'(NUM_WAYS - 1) - pb_way_t'(line[$clog2(NUM_BANKS)+SET_W]);
  endfunction

  // Log ways fill the way index from the top down
  function automatic pb_way_mask_t pb_log_way_mask(logic [1:0] log_ways);
    pb_way_mask_t mask;
    for (int way = 0; way < NUM_WAYS; way++) begin
      mask[way] = (way >= NUM_WAYS - int'(log_ways));
    end
    return mask;
  endfunction

  // The way that a GROW_LOG turns into the next log way
  function automatic pb_way_mask_t pb_pending_way_mask(logic [1:0] log_ways, logic log_pending);
    pb_way_mask_t mask;
    for (int way = 0; way < NUM_WAYS; way++) begin
      mask[way] = log_pending && (way == NUM_WAYS - 1 - int'(log_ways));
    end
    return mask;
  endfunction

  // Core port: fetch channel
  typedef struct packed {
    logic [FETCH_ID_W-1:0] id;
    pb_line_addr_t addr;
    logic next_line;
    logic victim_valid;
    pb_line_addr_t victim;
  } pb_fetch_req_t;

  typedef struct packed {
    logic [FETCH_ID_W-1:0] id;
    logic beat;
    pb_beat_data_t data;
    pb_beat_poison_t poison;
    logic streamed;
  } pb_fetch_rsp_t;

  // Core port: data channel
  typedef enum logic [2:0] {
    DOP_READ_SHARED = 3'd0,
    DOP_READ_UNIQUE = 3'd1,
    DOP_UPGRADE     = 3'd2,
    DOP_WRITEBACK   = 3'd3,
    DOP_CBO_CLEAN   = 3'd4,
    DOP_CBO_FLUSH   = 3'd5,
    DOP_CBO_INVAL   = 3'd6
  } pb_data_op_e;

  typedef struct packed {
    logic [DATA_ID_W-1:0] id;
    pb_data_op_e op;
    pb_line_addr_t addr;
    logic beat;
    pb_beat_data_t data;
    pb_beat_poison_t poison;
  } pb_data_req_t;

  typedef enum logic [1:0] {
    GRANT_NONE   = 2'd0,
    GRANT_SHARED = 2'd1,
    GRANT_UNIQUE = 2'd2
  } pb_grant_e;

  typedef enum logic {
    DRSP_DATA = 1'b0,
    DRSP_ACK  = 1'b1
  } pb_data_rsp_kind_e;

  typedef struct packed {
    logic [DATA_ID_W-1:0] id;
    pb_data_rsp_kind_e kind;
    pb_grant_e grant;
    logic beat;
    pb_beat_data_t data;
    pb_beat_poison_t poison;
  } pb_data_rsp_t;

  // Core port: snoops and their answers
  typedef enum logic [1:0] {
    SNP_INVALIDATE_I = 2'd0,
    SNP_SHARED       = 2'd1,
    SNP_INVALIDATE_D = 2'd2
  } pb_snoop_kind_e;

  typedef struct packed {
    pb_snoop_kind_e kind;
    pb_snoop_tag_t  tag;
    pb_line_addr_t  addr;
  } pb_snoop_t;

  typedef struct packed {
    pb_snoop_tag_t tag;
    pb_snoop_kind_e kind;
    logic has_data;
    logic beat;
    pb_beat_data_t data;
    pb_beat_poison_t poison;
  } pb_snoop_rsp_t;

  // Core port: retire log
  typedef pb_log_entry_t pb_retire_t;

  // Fabric channels
  typedef enum logic [2:0] {
    FREQ_READ_SHARED   = 3'd0,
    FREQ_READ_UNIQUE   = 3'd1,
    FREQ_WRITEBACK     = 3'd2,
    FREQ_WRITE_CLEAN   = 3'd3,
    FREQ_EVICT         = 3'd4,
    FREQ_CLEAN_SHARED  = 3'd5,
    FREQ_CLEAN_INVALID = 3'd6,
    FREQ_MAKE_INVALID  = 3'd7
  } pb_fab_req_op_e;

  typedef struct packed {
    pb_fab_id_t id;
    pb_fab_req_op_e op;
    pb_line_addr_t addr;
    logic prefetch;
  } pb_fab_req_t;

  typedef enum logic {
    FSNP_SHARED = 1'b0,
    FSNP_UNIQUE = 1'b1
  } pb_fab_snoop_op_e;

  typedef struct packed {
    pb_fab_id_t id;
    pb_fab_snoop_op_e op;
    pb_line_addr_t addr;
  } pb_fab_snoop_t;

  // Fabric state granted with read data
  typedef enum logic [1:0] {
    FST_SHARED       = 2'd0,
    FST_UNIQUE       = 2'd1,
    FST_UNIQUE_DIRTY = 2'd2
  } pb_fab_state_e;

  typedef struct packed {
    pb_fab_id_t id;
    logic beat;
    pb_fab_state_e state;
    pb_beat_data_t data;
    pb_beat_poison_t poison;
  } pb_fab_data_in_t;

  typedef struct packed {pb_fab_id_t id;} pb_fab_comp_t;

  typedef enum logic {
    FRSP_SNOOP    = 1'b0,
    FRSP_COMP_ACK = 1'b1
  } pb_fab_rsp_kind_e;

  typedef struct packed {
    pb_fab_rsp_kind_e kind;
    pb_fab_id_t id;
    logic has_data;
    logic kept_shared;
  } pb_fab_rsp_out_t;

  typedef enum logic {
    FDAT_WRITE = 1'b0,
    FDAT_SNOOP = 1'b1
  } pb_fab_data_kind_e;

  typedef struct packed {
    pb_fab_data_kind_e kind;
    pb_fab_id_t id;
    logic beat;
    pb_beat_data_t data;
    pb_beat_poison_t poison;
  } pb_fab_data_out_t;

  // Fabric transaction ID of a bank's MSHR
  typedef enum logic {
    TXN_READ      = 1'b0,
    TXN_WRITEBACK = 1'b1
  } pb_txn_slot_e;

  typedef struct packed {
    pb_bank_t bank;
    pb_mshr_t mshr;
    pb_txn_slot_e slot;
  } pb_txn_id_t;

  localparam int TXN_ID_W = $bits(pb_txn_id_t);

  // Configuration from the registers
  typedef struct packed {
    logic [LOG_LINE_NUM_W-1:0] base;
    logic [LOG_COUNT_W-1:0] lines;
  } pb_log_share_t;

  typedef struct packed {
    logic [NUM_CORES-1:0] stream_en;
    logic [NUM_CORES-1:0] log_en;
    logic mem_fill_en;
    logic [1:0] log_ways;
    logic log_pending;
    pb_way_mask_t [NUM_CORES-1:0] way_mask;
    pb_log_share_t [NUM_CORES-1:0] log_share;
  } pb_cfg_t;

  // Requests from the crossbar into a bank
  typedef enum logic [3:0] {
    RQ_FETCH        = 4'd0,
    RQ_READ_SHARED  = 4'd1,
    RQ_READ_UNIQUE  = 4'd2,
    RQ_UPGRADE      = 4'd3,
    RQ_WRITEBACK    = 4'd4,
    RQ_CBO_CLEAN    = 4'd5,
    RQ_CBO_FLUSH    = 4'd6,
    RQ_CBO_INVAL    = 4'd7,
    RQ_PREFETCH     = 4'd8,
    RQ_LOG_READ     = 4'd9,
    RQ_LOG_WRITE    = 4'd10,
    RQ_INDEX_UPDATE = 4'd11,
    RQ_NOTICE       = 4'd12
  } pb_req_op_e;

  // Prefetch and log read IDs carry the stream generation
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [STREAM_GEN_W-1:0] gen;
    logic [SVB_W-1:0] entry;
  } pb_prefetch_id_t;

  typedef struct packed {
    pb_core_t core;
    pb_req_op_e op;
    logic [REQ_ID_W-1:0] id;
    pb_line_addr_t addr;
    logic demand;
    logic stream_start;
    logic svb_hit;
    logic victim_valid;
    pb_line_addr_t victim;
    pb_log_line_t log_line;
    pb_idx_ptr_t idx_ptr;
  } pb_bank_req_t;

  // A claimed SVB entry raises its queued prefetch to demand, and names the
  // L1-I victim of the fetch that claimed it
  typedef struct packed {
    pb_core_t core;
    pb_line_addr_t addr;
    logic victim_valid;
    pb_line_addr_t victim;
  } pb_promote_t;

  // Bank response lanes toward one core
  typedef enum logic [1:0] {
    LANE_FETCH    = 2'd0,
    LANE_PREFETCH = 2'd1,
    LANE_DATA     = 2'd2
  } pb_lane_e;

  localparam int NUM_LANES = 3;

  typedef enum logic [3:0] {
    LB_FETCH_DATA    = 4'd0,
    LB_INVALIDATE_I  = 4'd1,
    LB_PREFETCH_DATA = 4'd2,
    LB_PREFETCH_DROP = 4'd3,
    LB_LOG_DATA      = 4'd4,
    LB_LOG_ACK       = 4'd5,
    LB_DATA          = 4'd6,
    LB_ACK           = 4'd7,
    LB_SNOOP_SHARED  = 4'd8,
    LB_SNOOP_INV_D   = 4'd9,
    LB_PREFETCH_SKIP = 4'd10,
    LB_POINTER       = 4'd11
  } pb_lane_kind_e;

  typedef struct packed {
    pb_lane_kind_e kind;
    logic [REQ_ID_W-1:0] id;
    pb_line_addr_t addr;
    pb_tracker_t tracker;
    pb_grant_e grant;
    pb_idx_ptr_t idx_ptr;
    logic log_bad;
    logic beat;
    logic last;
    pb_beat_data_t data;
    pb_beat_poison_t poison;
  } pb_lane_beat_t;

  // Snoop answer from a core port to the owning bank, whole line
  typedef struct packed {
    pb_core_t core;
    pb_tracker_t tracker;
    pb_snoop_kind_e kind;
    logic has_data;
    pb_line_t line;
  } pb_bank_snoop_rsp_t;

  // Bank to writeback buffer
  typedef struct packed {
    pb_txn_id_t txn;
    pb_fab_req_op_e op;
    pb_line_addr_t addr;
    pb_line_t line;
  } pb_wb_push_t;

  // Bank answer to an external snoop
  typedef enum logic [1:0] {
    SNRSP_NO_DATA = 2'd0,
    SNRSP_DATA    = 2'd1,
    SNRSP_WB_BUF  = 2'd2
  } pb_snoop_src_e;

  typedef struct packed {
    pb_fab_id_t id;
    pb_snoop_src_e src;
    pb_txn_id_t wb_txn;
    logic kept_shared;
    logic cancel_wb;
    pb_line_t line;
  } pb_ext_snoop_rsp_t;

  // Maintenance walker operations
  typedef enum logic [2:0] {
    WALK_INIT      = 3'd0,
    WALK_FLUSH     = 3'd1,
    WALK_FLUSH_WAY = 3'd2,
    WALK_CLEAR_WAY = 3'd3
  } pb_walk_op_e;

  typedef struct packed {
    pb_walk_op_e op;
    pb_set_t set;
    pb_way_t way;
  } pb_walk_req_t;

  typedef enum logic [1:0] {
    WALK_DONE  = 2'd0,
    WALK_RETRY = 2'd1,
    WALK_ERROR = 2'd2
  } pb_walk_status_e;

  typedef struct packed {
    pb_walk_status_e status;
    pb_set_t set;
    pb_way_t way;
  } pb_walk_rsp_t;

  // Maintenance commands from the registers
  typedef enum logic [2:0] {
    MAINT_NONE          = 3'd0,
    MAINT_FLUSH_ALL     = 3'd1,
    MAINT_FLUSH_SET_WAY = 3'd2,
    MAINT_GROW_LOG      = 3'd3,
    MAINT_SHRINK_LOG    = 3'd4
  } pb_maint_op_e;

  typedef struct packed {
    pb_maint_op_e op;
    pb_bank_t bank;
    pb_set_t set;
    pb_way_t way;
  } pb_maint_cmd_t;

  // Busy rises within a few cycles of an accepted command and holds until
  // the end; done and error are one-cycle pulses at the end.
  typedef struct packed {
    logic init_done;
    logic busy;
    logic done;
    logic error;
    logic [1:0] log_ways;
    logic log_pending;
  } pb_maint_status_t;

  // Error records
  typedef enum logic [3:0] {
    ERR_NONE        = 4'd0,
    ERR_TAG_SINGLE  = 4'd1,
    ERR_TAG_DOUBLE  = 4'd2,
    ERR_TAG_HARD    = 4'd3,
    ERR_DATA_SINGLE = 4'd4,
    ERR_DATA_DOUBLE = 4'd5,
    ERR_POISON_FILL = 4'd6,
    ERR_LOG_DOUBLE  = 4'd7,
    ERR_FABRIC_ID   = 4'd8,
    ERR_CORE_ANSWER = 4'd9,
    ERR_LOG_SHARE   = 4'd10,
    ERR_WAY_MASK    = 4'd11
  } pb_err_kind_e;

  typedef struct packed {
    pb_err_kind_e kind;
    pb_bank_t bank;
    pb_core_t core;
    pb_set_t set;
    pb_way_t way;
    pb_line_addr_t addr;
  } pb_err_rec_t;

  // Reports that the units of one bank can make in one cycle
  localparam int ERR_KINDS = 1 << $bits(pb_err_kind_e);
  localparam int ERR_TAG_REPORTS = 1;
  localparam int ERR_DATA_REPORTS = 2;
  localparam int ERR_MSHR_REPORTS = 2;
  localparam int ERR_COH_REPORTS = NUM_CORES;
  localparam int ERR_BANK_REPORTS = ERR_TAG_REPORTS + ERR_DATA_REPORTS + ERR_MSHR_REPORTS +
      ERR_COH_REPORTS;
  localparam int ERR_COUNT_W = $clog2(ERR_BANK_REPORTS + 1);
  // A stray read beat 1 and a stray completion
  localparam int ERR_FABRIC_ID_REPORTS = 2;
  localparam int ERR_FABRIC_ID_W = $clog2(ERR_FABRIC_ID_REPORTS + 1);

  typedef logic [ERR_KINDS-1:0] pb_err_kinds_t;
  typedef logic [ERR_COUNT_W-1:0] pb_err_count_t;
  typedef logic [ERR_FABRIC_ID_W-1:0] pb_err_fabric_ids_t;

  // Reports of one cycle: their number, the set of their kinds (bit k for kind k), how many of
  // them are FABRIC_ID, which the fabric counter adds, and the record of highest priority
  typedef struct packed {
    pb_err_count_t      count;
    pb_err_kinds_t      kinds;
    pb_err_fabric_ids_t fabric_ids;
    pb_err_rec_t        rec;
  } pb_err_report_t;

  // Bank events counted by the registers, one pulse a cycle each
  typedef struct packed {
    logic access;
    logic hit;
    logic miss;
    logic fill;
    logic writeback;
    logic ext_snoop;
    logic back_invalidate;
    logic index_update;
    logic index_drop;
    logic prefetch_drop;
    logic prefetch_aged;
    logic tag_corrected;
    logic data_corrected;
    logic uncorrectable;
    logic mshr_full;
    logic victim_notice;
    logic notice_drop;
    logic prefetch_skip;
  } pb_bank_events_t;

  // Core events counted by the registers. The port, the SVB, the stream
  // engine and the log writer each drive their own fields, and the top ORs them.
  typedef struct packed {
    logic fetch;
    logic svb_hit;
    logic svb_claim_hit;
    logic stream_alloc;
    logic stream_end_check;
    logic stream_end_bad;
    logic stream_end_order;
    logic stream_end_range;
    logic prefetch_issued;
    logic prefetch_skipped;
    logic block_consumed;
    logic block_discarded;
    logic block_invalidated;
    logic block_dropped;
    logic log_entry;
    logic log_entry_drop;
    logic log_read;
    logic log_write;
    logic log_bad;
    logic index_issued;
    logic index_drop;
    logic pointer_lost;
  } pb_core_events_t;

  // Readable part of one core's log share, published by its log writer to
  // every stream engine. Offsets count lines from the share's base.
  typedef struct packed {
    logic active;
    logic wrapped;
    logic lap;
    logic [LOG_COUNT_W-1:0] pack_ptr;
    logic [LOG_COUNT_W-1:0] ack_ptr;
  } pb_log_window_t;

  // How a streamed block ended, reported by the SVB to its stream engine
  typedef enum logic [2:0] {
    END_CONSUMED    = 3'd0,
    END_DISCARDED   = 3'd1,
    END_INVALIDATED = 3'd2,
    END_DROPPED     = 3'd3,
    END_SKIPPED     = 3'd4
  } pb_svb_end_e;

  localparam int SVB_END_KINDS = 5;

  typedef struct packed {
    logic valid;
    logic [STREAM_W-1:0] stream;
    logic [STREAM_GEN_W-1:0] gen;
    logic [SVB_W-1:0] entry;
  } pb_svb_end_t;

endpackage
