// Shared widths, records and enums of the Askeaton-DBA block.
package ask_pkg;

  // TIMEBASE
  localparam int unsigned FRAME_CYCLES = 38880;
  localparam int unsigned FRAME_CYCLE_W = 16;
  localparam int unsigned NOW_W = 32;
  localparam int unsigned FRAME_NO_W = 32;
  localparam int unsigned FRAME_TAG_W = 2;
  localparam int unsigned WORD_POS_W = 16;
  localparam int unsigned SLOT_PERIOD = 16;

  // FULL-SIZE COUNTS
  localparam int unsigned MAX_PORTS = 4;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned MAX_ALLOCS_PER_PORT = 512;
  localparam int unsigned ALLOC_W = 9;
  localparam int unsigned AID_W = PORT_W + ALLOC_W;
  localparam int unsigned TERMS_PER_PORT = 128;
  localparam int unsigned TERM_W = 7;
  localparam int unsigned AGG_W = PORT_W + TERM_W;  // aggregate index, port * 128 + terminal
  localparam int unsigned MAX_AGGREGATES = MAX_PORTS * TERMS_PER_PORT;
  localparam int unsigned NUM_VLANS = 4096;
  localparam int unsigned VID_W = 12;
  localparam int unsigned MAX_POLICERS = 4096;
  localparam int unsigned POL_W = 12;
  localparam int unsigned MAX_CELLS = 8192;
  localparam int unsigned CELL_W = 13;
  localparam int unsigned NUM_QUEUES = 256;
  localparam int unsigned QUEUE_W = 8;
  localparam int unsigned NUM_GROUPS = 32;
  localparam int unsigned GROUP_W = 5;
  localparam int unsigned NUM_LEVELS = 8;
  localparam int unsigned LEVEL_W = 3;

  // FRAMES AND CELLS
  localparam int unsigned LEN_W = 14;
  localparam int unsigned MIN_FRAME_BYTES = 64;
  localparam int unsigned MAX_FRAME_BYTES = 9600;
  localparam int unsigned CELL_BYTES = 128;
  localparam int unsigned ROW_BITS = 256;
  localparam int unsigned ROW_BYTES = 32;
  localparam int unsigned ROWS_PER_CELL = 4;
  localparam int unsigned ROW_IN_CELL_W = 2;
  localparam int unsigned CELL_COUNT_W = 8;
  localparam int unsigned BYTES_W = 21;  // up to 1 MiB inclusive
  localparam int unsigned BEAT_BITS = 128;
  localparam int unsigned BEAT_BYTES = 16;

  // POLICER FIXED POINT
  localparam int unsigned RATE_FRAC_W = 32;
  localparam int unsigned RATE_W = 35;  // 3.32 bytes per cycle
  localparam int unsigned BURST_W = 24;  // bucket size in bytes
  localparam int unsigned BUCKET_W = BURST_W + RATE_FRAC_W;

  // UPLINK PACER, BYTES PER CYCLE WITH 16 FRACTIONAL BITS
  localparam int unsigned PACE_FRAC_W = 16;
  localparam logic [23:0] PACE_RATE_10G = 24'd263374;
  localparam logic [23:0] PACE_RATE_25G = 24'd658436;
  localparam int unsigned LINE_OVERHEAD_BYTES = 20;

  // GRANT PATH
  localparam int unsigned GRANT_WORDS_W = 16;
  localparam int unsigned BUDGET_W = 22;
  localparam int unsigned DEMAND_W = 32;
  localparam int unsigned INTERVAL_LOG_W = 3;  // service interval 1 to 64 frames
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned OVERHEAD_W = 8;
  localparam int unsigned MAP_SLOT_W = 9;

  // DECISION TIMING, IN CYCLES
  localparam int unsigned ING_DESC_LATENCY = 3;  // end word to descriptor
  localparam int unsigned SLOT_EARLIEST = 4;  // end word to first usable slot
  localparam int unsigned CLS_OP_LATENCY = 2;  // slot to policer op issue
  localparam int unsigned POL_COLOR_LATENCY = 8;  // op issue to color
  localparam int unsigned ADMIT_LATENCY = 12;  // slot to admission decision
  localparam int unsigned SCH_VISIBLE_LATENCY = 4;  // decision to scheduler visibility
  localparam int unsigned RELEASE_LATENCY = 4;  // first beat to admission visibility
  localparam int unsigned POP_LATENCY = 1;  // pop request to head descriptor

  // FRAMER STREAM
  typedef enum logic [1:0] {
    FK_FRAME  = 2'd0,
    FK_REPORT = 2'd1,
    FK_DELIM  = 2'd2,
    FK_IDLE   = 2'd3
  } framer_kind_e;

  typedef struct packed {
    framer_kind_e kind;
    logic sof;
    logic eof;
    logic [1:0] last_bytes;  // valid bytes in the end word, less one
    logic fcs_error;
    logic [TERM_W-1:0] terminal;
    logic [ALLOC_W-1:0] alloc;
    logic [FRAME_TAG_W-1:0] frame_tag;
    logic [31:0] data;
  } framer_word_t;

  // TAGS AND COLORS
  typedef enum logic [1:0] {
    TAG_NONE = 2'd0,
    TAG_C = 2'd1,
    TAG_S_C = 2'd2,
    TAG_S = 2'd3
  } tag_fmt_e;

  typedef enum logic [1:0] {
    COLOR_GREEN = 2'd0,
    COLOR_YELLOW = 2'd1,
    COLOR_RED = 2'd2
  } color_e;

  typedef enum logic [2:0] {
    FST_GOOD = 3'd0,
    FST_FCS = 3'd1,
    FST_OVERSIZE = 3'd2,
    FST_NOT_MEMBER = 3'd3,
    FST_TRUNCATED = 3'd4,
    FST_MALFORMED = 3'd5
  } frame_status_e;

  // INGRESS TO CLASSIFIER
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [TERM_W-1:0] terminal;
    logic [ALLOC_W-1:0] alloc;
    logic [VID_W-1:0] vid;
    logic [2:0] pcp;
    logic dei;
    tag_fmt_e tag_fmt;
    logic [LEN_W-1:0] length;  // bytes including FCS
    logic [CELL_W-1:0] first_cell;
    logic [CELL_W-1:0] last_cell;
    logic [CELL_COUNT_W-1:0] cell_count;
  } frame_desc_t;

  // ONE CELL CHAIN TO RECLAIM
  typedef struct packed {
    logic [CELL_W-1:0] first_cell;
    logic [CELL_COUNT_W-1:0] cell_count;
  } reclaim_req_t;

  // CELL ALLOCATION AND ROW WRITES
  typedef struct packed {
    logic first;  // no previous cell to link from
    logic [CELL_W-1:0] prev_cell;
    logic bank;  // preferred bank
  } cell_req_t;

  typedef struct packed {
    logic none;  // both free lists empty
    logic [CELL_W-1:0] cell_index;
  } cell_rsp_t;

  typedef struct packed {
    logic [CELL_W-1:0] cell_index;
    logic [ROW_IN_CELL_W-1:0] row;
    logic [ROW_BITS-1:0] data;
  } row_write_t;

  // MEMBERSHIP ROW, ONE PER PORT AND TERMINAL
  typedef struct packed {
    logic [2:0] default_pcp;
    logic [VID_W-1:0] default_vid;
    logic [3:0][VID_W-1:0] range_hi;  // inclusive, empty when below range_lo
    logic [3:0][VID_W-1:0] range_lo;
  } member_row_t;

  // VLAN TABLE ROW
  typedef struct packed {
    logic aggregate;  // police the frame in its terminal's aggregate as well
    logic valid;
    logic remark_pcp;  // write class into outer PCP
    logic remark_dei;  // write color into outer DEI
    logic [2:0] traffic_class;
    logic [GROUP_W-1:0] group;
    logic [QUEUE_W-1:0] queue_id;
    logic [POL_W-1:0] policer;
  } vlan_row_t;

  // CLASSIFIER TO POLICER AND QUEUE MANAGER
  typedef struct packed {
    logic aggregate;  // the VLAN row's aggregate bit
    logic [AGG_W-1:0] agg;  // port * 128 + terminal
    logic [POL_W-1:0] policer;
    logic [LEN_W-1:0] length;
    logic dei;
  } pol_op_t;

  typedef struct packed {
    logic drop;  // invalid VLAN entry
    logic [VID_W-1:0] vid;
    logic [PORT_W-1:0] port;
    logic [QUEUE_W-1:0] queue_id;
    logic [GROUP_W-1:0] group;
    logic [2:0] traffic_class;
    logic remark_pcp;
    logic remark_dei;
    tag_fmt_e tag_fmt;
    logic [LEN_W-1:0] length;
    logic [CELL_W-1:0] first_cell;
    logic [CELL_COUNT_W-1:0] cell_count;
  } cls_desc_t;

  typedef struct packed {
    logic agg_red;  // the aggregate turned the frame red from green or yellow
    logic [AGG_W-1:0] agg;  // the frame's aggregate index, whether or not it was policed there
    color_e color;  // final color; a re-marked red frame is red with drop clear
    logic drop;
  } pol_result_t;

  // POLICER ROWS
  // A VLAN policer row and an aggregate row have the same layout. In an
  // aggregate row the color_aware bit is the aggregate's enable, because an
  // aggregate is always color-aware.
  typedef struct packed {
    logic fill;  // set both buckets full instead of refilling, not stored
    logic color_aware;  // enable, in an aggregate row
    logic red_drop;
    logic [BURST_W-1:0] pbs;
    logic [BURST_W-1:0] cbs;
    logic [RATE_W-1:0] pir;
    logic [RATE_W-1:0] cir;
  } pol_cfg_row_t;

  typedef struct packed {
    logic [NOW_W-1:0] last;
    logic [BUCKET_W-1:0] tp;
    logic [BUCKET_W-1:0] tc;
  } pol_state_row_t;

  // QUEUE MANAGER AND SCHEDULER
  typedef struct packed {
    logic [QUEUE_W-1:0] queue_id;
    logic [LEN_W-1:0]   length;
  } admit_event_t;

  typedef struct packed {
    logic [QUEUE_W-1:0] queue_id;
    logic [GROUP_W-1:0] group;
    color_e color;  // green or yellow
    logic [2:0] traffic_class;
    logic remark_pcp;
    logic remark_dei;
    tag_fmt_e tag_fmt;
    logic [LEN_W-1:0] length;
    logic [CELL_W-1:0] first_cell;
    logic [CELL_COUNT_W-1:0] cell_count;
  } egress_desc_t;

  typedef struct packed {
    logic [QUEUE_W-1:0] queue_id;
    logic [GROUP_W-1:0] group;
    color_e color;
    logic [LEN_W-1:0] length;
    logic [CELL_COUNT_W-1:0] cell_count;
  } release_event_t;

  typedef struct packed {
    logic [CELL_W-1:0] first_cell;
    logic [LEN_W-1:0]  length;
  } read_cmd_t;

  typedef struct packed {
    logic last;
    logic [ROW_BITS-1:0] data;
  } read_row_t;

  typedef struct packed {
    logic [BYTES_W-1:0] yellow_thresh;
    logic [BYTES_W-1:0] green_thresh;
    logic [3:0] yellow_alpha;  // limit = free bytes * 2^alpha / 16
    logic [3:0] green_alpha;
  } queue_adm_row_t;

  typedef struct packed {
    logic [BYTES_W-1:0] yellow_thresh;
    logic [BYTES_W-1:0] green_thresh;
  } group_adm_row_t;

  typedef struct packed {
    logic [LEVEL_W-1:0] level;
    logic [LEN_W-1:0]   quantum;
  } queue_sch_row_t;

  typedef struct packed {
    logic [CELL_W:0] cells;
    logic [BYTES_W-1:0] yellow;
    logic [BYTES_W-1:0] green;
  } depth_row_t;

  // INGRESS EVENTS FOR THE GRANT PATH
  typedef struct packed {
    logic [ALLOC_W-1:0] alloc;
    logic [FRAME_TAG_W-1:0] frame_tag;
    logic [DEMAND_W-1:0] words;
  } report_event_t;

  typedef struct packed {
    logic [FRAME_TAG_W-1:0] frame_tag;
    logic [WORD_POS_W-1:0]  word;
  } delim_event_t;

  typedef struct packed {
    logic [ALLOC_W-1:0] alloc;
    logic [FRAME_TAG_W-1:0] frame_tag;
    logic [GRANT_WORDS_W-1:0] words;  // frame words plus encapsulation words
  } used_event_t;

  typedef struct packed {
    logic fcs;
    logic runt;
    logic oversize;
    logic not_member;
    logic malformed;
    logic truncated;
    logic report_ignored;
  } ing_event_t;

  // ALLOCATION PROFILE ROW
  typedef enum logic {
    MODE_STATUS  = 1'b0,
    MODE_MONITOR = 1'b1
  } demand_mode_e;

  typedef struct packed {
    logic enable;
    demand_mode_e mode;
    logic [TERM_W-1:0] terminal;
    logic [GROUP_W-1:0] group;
    logic [INTERVAL_LOG_W-1:0] interval_log;
    logic [5:0] phase;
    logic [WEIGHT_W-1:0] weight;
    logic [BUDGET_W-1:0] fixed;  // words per service interval
    logic [BUDGET_W-1:0] assured;  // words per service interval
    logic [GRANT_WORDS_W-1:0] non_assured;  // words per frame
    logic [GRANT_WORDS_W-1:0] maximum;  // words per frame
    logic [GRANT_WORDS_W-1:0] monitor_step;
  } profile_row_t;

  typedef struct packed {
    logic [BYTES_W-1:0] upper;
    logic [BYTES_W-1:0] lower;
  } group_scale_row_t;

  localparam int unsigned RECIPROCAL_W = 33;  // 2^32 / 1 needs the extra bit

  // A replayed group scaling write carries the reciprocal computed at staging.
  typedef struct packed {
    logic [RECIPROCAL_W-1:0] reciprocal;
    group_scale_row_t row;
  } group_scale_cmd_t;

  // MAPPER TO ALLOCATION ENGINE
  typedef struct packed {
    logic [ALLOC_W-1:0] alloc;
    logic [PORT_W-1:0]  port;
  } sweep_req_t;

  typedef struct packed {
    logic active;  // enabled and terminal not suppressed
    logic [TERM_W-1:0] terminal;
    logic report_req;
    logic [6:0] frames_left;  // frames to the end of the service interval, 1 to 64
    logic [GRANT_WORDS_W-1:0] poll;  // report word or monitoring probe
    logic [BUDGET_W-1:0] budget;  // fixed words left in the interval before this map
    logic [BUDGET_W-1:0] assured_budget;  // assured words left before this map
    logic [BUDGET_W+1:0] guaranteed;  // poll, fixed budget and assured words
    logic [GRANT_WORDS_W-1:0] non_assured;
    logic [GRANT_WORDS_W-1:0] best_effort;
    logic [WEIGHT_W-1:0] weight;
    logic [GRANT_WORDS_W-1:0] maximum;
  } request_t;

  typedef struct packed {
    logic                poll_missed;        // guaranteed grant below the poll
    logic [ALLOC_W-1:0]  alloc;
    logic [PORT_W-1:0]   port;
    logic [BUDGET_W-1:0] remaining;          // fixed words left after this map
    logic [BUDGET_W-1:0] assured_remaining;  // assured words left after this map
  } budget_write_t;

  // MAP RECORDS
  typedef struct packed {
    logic burst_first;  // first grant of its terminal's burst
    logic [TERM_W-1:0] terminal;
    logic [ALLOC_W-1:0] alloc;
    logic [WORD_POS_W-1:0] start;
    logic [GRANT_WORDS_W-1:0] size;
    logic report_req;
  } map_rec_t;

  typedef enum logic {
    MAP_FULL = 1'b0,
    MAP_FALLBACK = 1'b1
  } map_kind_e;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    map_kind_e kind;
    logic [MAP_SLOT_W-1:0] slot;
    map_rec_t rec;
  } map_write_t;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    map_kind_e kind;
    logic [MAP_SLOT_W:0] count;  // records in the map
    logic rate_low;  // built for 2.48832 Gb/s
    logic [WORD_POS_W-1:0] quiet_length;  // quiet window at word 0, 0 for none
    logic [OVERHEAD_W+1:0] overhead;  // guard, preamble and delimiter words
    logic [OVERHEAD_W-1:0] delimiter_words;
  } map_done_t;

  typedef enum logic [1:0] {
    OUTCOME_NONE = 2'd0,
    OUTCOME_ON_TIME = 2'd1,
    OUTCOME_OUT_OF_WINDOW = 2'd2,
    OUTCOME_MISSING = 2'd3
  } outcome_e;

  typedef struct packed {
    logic suppressed;
    outcome_e last_outcome;
    logic [7:0] fault_count;
  } terminal_row_t;

  typedef struct packed {
    logic [ALLOC_W-1:0] alloc;
    logic [FRAME_TAG_W-1:0] frame_tag;  // frame the map is for
    logic report_req;
    logic [GRANT_WORDS_W-1:0] words;
  } charge_event_t;

  // TIMELINE WALKERS
  typedef struct packed {
    logic valid;
    logic [TERM_W-1:0] terminal;
    logic [WORD_POS_W-1:0] start;
  } tl_burst_t;

  typedef struct packed {
    logic valid;
    logic [TERM_W-1:0] terminal;
  } tl_pointer_t;

  // A walker holds its burst, the next one with its start word and the one
  // after that, so that moving on needs one search and one table read.
  typedef struct packed {
    tl_burst_t   current;
    tl_burst_t   next;
    tl_pointer_t after;
  } tl_cursor_t;

  function automatic tl_burst_t tl_read_burst(
      input tl_pointer_t position, input logic [TERMS_PER_PORT-1:0][WORD_POS_W-1:0] start);
    tl_read_burst.valid = position.valid;
    tl_read_burst.terminal = position.terminal;
    tl_read_burst.start = start[position.terminal];
  endfunction

  // CONFIGURATION BUS
  typedef enum logic [3:0] {
    TBL_MEMBER = 4'd0,
    TBL_VLAN = 4'd1,
    TBL_POL_CFG = 4'd2,
    TBL_QUEUE_ADM = 4'd3,
    TBL_GROUP_ADM = 4'd4,
    TBL_QUEUE_SCH = 4'd5,
    TBL_PROFILE = 4'd6,
    TBL_GROUP_SCALE = 4'd7,
    TBL_DEMAND = 4'd8,
    TBL_QUEUE_DEPTH = 4'd9,
    TBL_GROUP_DEPTH = 4'd10,
    TBL_TERMINAL = 4'd11,
    TBL_POL_STATE = 4'd12,
    TBL_AGG_CFG = 4'd13,
    TBL_AGG_STATE = 4'd14
  } cfg_table_e;

  localparam int unsigned CFG_DATA_W = 128;
  localparam int unsigned CFG_INDEX_W = 16;

  typedef struct packed {
    logic valid;
    logic write;
    cfg_table_e table_id;
    logic [CFG_INDEX_W-1:0] index;
    logic [CFG_DATA_W-1:0] data;
  } cfg_req_t;

  typedef struct packed {
    logic init_done;  // tables cleared after reset
    logic ack;  // one cycle, once per request
    logic error;  // index out of range or read-only table written
    logic [CFG_DATA_W-1:0] rdata;
  } cfg_rsp_t;

  typedef enum logic [3:0] {
    OWN_ING = 4'd0,
    OWN_CLS = 4'd1,
    OWN_POL = 4'd2,
    OWN_QM  = 4'd3,
    OWN_SCH = 4'd4,
    OWN_DEM = 4'd5,
    OWN_MAP = 4'd6,
    OWN_TL  = 4'd7
  } cfg_owner_e;

  localparam int unsigned NUM_OWNERS = 8;

  // RUN-TIME REGISTERS
  typedef struct packed {
    logic enable;
    logic rate_low;  // 2.48832 Gb/s
    logic [LEN_W-1:0] max_length;
    logic [OVERHEAD_W-1:0] guard_words;
    logic [OVERHEAD_W-1:0] preamble_words;
    logic [OVERHEAD_W-1:0] delimiter_words;
    logic [OVERHEAD_W-1:0] window_tolerance;
    logic [OVERHEAD_W-1:0] strobe_offset;
    logic [2:0] quiet_period_log;  // period of 2^n frames
    logic [6:0] quiet_phase;
    logic [WORD_POS_W-1:0] quiet_length;  // words, 0 for no quiet window
    logic [OVERHEAD_W-1:0] encap_words;
    logic [FRAME_CYCLE_W-1:0] deadline;  // cycle of the pass's frame
    logic [7:0] fault_limit;
    logic [WORD_POS_W-1:0] report_lag;  // words a delimiter report may trail its burst
    logic [GRANT_WORDS_W-1:0] idle_words;  // unused words that still count as a filled grant
  } port_regs_t;

  typedef struct packed {
    port_regs_t [MAX_PORTS-1:0] port;
    logic [FRAME_CYCLE_W-1:0] handover_cycle;  // cycle of frame N+1 that starts the map for N+2
    logic uplink_25g;
    logic [CELL_W-1:0] reserve_cells;
  } cfg_regs_t;

  // STATUS TOWARD THE REGISTERS
  typedef struct packed {
    logic [MAX_PORTS-1:0] pass_late;
    logic [MAX_PORTS-1:0] clipped;
    logic [MAX_PORTS-1:0] delim_fault;
    logic [MAX_PORTS-1:0] ranging;
    logic vlan_invalid;
    logic admit_drop;
    logic red_drop;
    logic [MAX_PORTS-1:0] drift;
    logic [MAX_PORTS-1:0] handover_cut;
  } status_events_t;

  // TIMELINE EVENT QUEUES
  localparam int unsigned TL_QUEUE_DEPTH = 16;
  localparam int unsigned TL_QUEUE_COUNT_W = 5;
  localparam int unsigned TL_DROPPED_W = 16;
  localparam int unsigned DRIFT_OFFSET_W = 9;  // on-time offsets lie within +-255 words
  localparam int unsigned DRIFT_FRAME_W = 8;
  localparam int unsigned RANGING_FRAME_W = 15;

  typedef logic [7:0] drift_limit_t;  // words, 0 turns drift events off

  // Both events have the layout of their pop registers.
  typedef struct packed {
    logic valid;
    logic [TERM_W-1:0] terminal;
    logic [DRIFT_FRAME_W-1:0] frame;
    logic [WORD_POS_W-1:0] offset;  // found word minus expected word, two's complement
  } drift_event_t;

  typedef struct packed {
    logic valid;
    logic [RANGING_FRAME_W-1:0] frame;
    logic [WORD_POS_W-1:0] word;
  } ranging_event_t;

  typedef struct packed {
    logic [TL_DROPPED_W-1:0] dropped;  // wraps
    logic [TL_QUEUE_COUNT_W-1:0] entries;
  } tl_queue_status_t;

  typedef struct packed {
    drift_event_t drift;
    tl_queue_status_t drift_status;
    ranging_event_t ranging;
    tl_queue_status_t ranging_status;
  } tl_queues_t;

  typedef struct packed {
    logic drift;
    logic ranging;
  } tl_pops_t;

  // STATISTICS
  localparam int unsigned STAT_COUNT_W = 64;
  localparam int unsigned STAT_INC_W = 32;
  localparam int unsigned STAT_COLORS = 3;
  localparam int unsigned STAT_DATA_WORDS = 12;
  localparam int unsigned STAT_ROW_W = 16;

  typedef enum logic [1:0] {
    STAT_VLAN  = 2'd0,
    STAT_GRANT = 2'd1,
    STAT_AGG   = 2'd2
  } stat_table_e;

  typedef struct packed {
    stat_table_e table_id;
    logic clear;
    logic [STAT_ROW_W-1:0] row;  // VID, 512 * port + index, or 128 * port + terminal
  } stat_cmd_t;

  // Bytes or granted words in the low half, frames in the high half.
  typedef struct packed {
    logic [STAT_COUNT_W-1:0] frames;
    logic [STAT_COUNT_W-1:0] amount;
  } stat_pair_t;

  typedef struct packed {
    logic [VID_W-1:0] vid;
    color_e color;
    logic [LEN_W-1:0] length;
  } stat_update_t;

endpackage
