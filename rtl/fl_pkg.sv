// Shared types, widths and field layouts of the Foula-TTE switch core.
package fl_pkg;

  // SIZES
  localparam int NUM_PORTS = 8;
  localparam int PORT_W = 3;
  localparam int DATA_W = 64;
  localparam int KEEP_W = 8;
  localparam int WORD_W = 256;  // buffer word, four beats
  localparam int BEATS_PER_WORD = 4;
  localparam int WORD_IDX_W = 3;  // word index within a cell
  localparam int WORDS_PER_CELL = 8;
  localparam int CELL_BYTES = 256;
  localparam int NUM_CELLS = 512;
  localparam int CELL_W = 9;
  localparam int NUM_BANKS = 4;
  localparam int BANK_DEPTH = 1024;
  localparam int BANK_AW = 10;
  localparam int CNT_CELLS_W = 10;  // 0..512
  localparam int MAX_FRAME_CELLS = 6;
  localparam int NCELLS_W = 3;

  // Frame lengths on the AXI ports, FCS excluded
  localparam int MIN_FRAME = 60;
  localparam int MAX_FRAME = 1514;
  localparam int LEN_W = 11;

  // Tables
  localparam int VL_ID_W = 16;
  localparam int NUM_VLS = 4096;
  localparam int VL_IDX_W = 12;
  localparam int VL_TAG_W = 4;
  localparam int NUM_POLICERS = 1024;
  localparam int POL_IDX_W = 10;
  localparam int NUM_SLOTS = 256;
  localparam int SLOT_W = 8;
  localparam int SCHED_DEPTH = 512;
  localparam int SCHED_AW = 9;
  localparam int SCHED_CNT_W = 10;  // 0..512

  // Synchronization
  localparam int NUM_SM = 32;
  localparam int SM_IDX_W = 5;
  localparam int MEMB_CNT_W = 6;  // 0..32
  localparam int CYCLE_W = 8;  // integration cycle number, cluster length up to 256
  localparam int CLUSTER_LEN_W = 9;
  localparam int PQ_DEPTH = 32;
  localparam int PQ_CNT_W = 6;
  localparam int NUM_PROC = 4;
  localparam int MAX_F = 2;
  localparam int PCF_QUEUE_DEPTH = 4;

  // Time formats
  localparam int FRAC_W = 16;
  localparam int TIME_W = 80;  // 64.16 ns
  localparam int CTIME_W = 48;  // 32.16 ns, time within an integration cycle
  localparam int NS_W = 64;
  localparam int PERIOD_FRAC_W = 28;  // nominal period and rate trim in 2^-28 ns

  // Bank read latency from grant to data, in cycles
  localparam int BUF_RD_LAT = 2;

  // Permanence records are released this long after their permanence point
  localparam int PERM_LAG_NS = 256;
  // Compression windows are closed this long after the release of their end. The
  // margin covers a full permanence queue released one record a cycle and the
  // seven cycles from the due compare to the compression engine, 39 cycles at a
  // PERIOD of up to 2.4 ns.
  localparam int CLOSE_MARGIN_NS = 96;
  // Smallest compression overhead Tco that software may program
  localparam int TCO_MIN_NS = 512;

  typedef logic [TIME_W-1:0] fl_time_t;
  typedef logic [CTIME_W-1:0] fl_ctime_t;
  typedef logic signed [CTIME_W-1:0] fl_toff_t;
  typedef logic [CELL_W-1:0] fl_cell_t;
  typedef logic [NUM_PORTS-1:0] fl_pmask_t;

  // ENUMERATIONS
  typedef enum logic [1:0] {
    CLASS_TT = 2'd0,
    CLASS_RC = 2'd1,
    CLASS_BE = 2'd2
  } fl_class_e;

  typedef enum logic [1:0] {
    PCF_KIND_NONE = 2'd0,
    PCF_KIND_SM   = 2'd1,  // carries exactly its SM bit
    PCF_KIND_CM   = 2'd2   // compressed or relayed, bits within the master mask
  } fl_pcf_kind_e;

  typedef enum logic [3:0] {
    PCF_TYPE_IN = 4'h2,
    PCF_TYPE_CS = 4'h4,
    PCF_TYPE_CA = 4'h8
  } fl_pcf_type_e;

  typedef enum logic [1:0] {
    ROLE_SM = 2'd0,
    ROLE_SC = 2'd1,
    ROLE_CM = 2'd2,
    ROLE_STANDALONE = 2'd3
  } fl_role_e;

  typedef enum logic [2:0] {
    PST_DISABLED   = 3'd0,
    PST_INTEGRATE  = 3'd1,
    PST_COLD_START = 3'd2,
    PST_CA_WAIT    = 3'd3,
    PST_SYNC       = 3'd4,
    PST_STABLE     = 3'd5
  } fl_pstate_e;

  localparam int DROP_W = 5;
  localparam int NUM_DROP_REASONS = 19;

  typedef enum logic [DROP_W-1:0] {
    DROP_NONE        = 5'd0,
    DROP_MAC_ERROR   = 5'd1,
    DROP_RUNT        = 5'd2,
    DROP_OVERSIZE    = 5'd3,
    DROP_UNKNOWN_VL  = 5'd4,
    DROP_WRONG_PORT  = 5'd5,
    DROP_PCF_SOURCE  = 5'd6,
    DROP_TT_WINDOW   = 5'd7,
    DROP_TT_UNSYNC   = 5'd8,
    DROP_RC_CONTRACT = 5'd9,
    DROP_QUOTA       = 5'd10,
    DROP_BUFFER_FULL = 5'd11,
    DROP_TT_OVERRUN  = 5'd12,
    DROP_TT_AGED     = 5'd13,
    DROP_TT_LATE     = 5'd14,
    DROP_PCF_INVALID = 5'd15,
    DROP_PCF_TC      = 5'd16,
    DROP_PQ_FULL     = 5'd17,
    DROP_NO_PROCESS  = 5'd18
  } fl_drop_e;

  // Reasons that raise the drop interrupt
  localparam logic [31:0] DROP_FAULT_MASK = 32'h0007_FFFE;

  // TABLE ENTRIES, {word 1, word 0} as seen through the register windows
  typedef struct packed {
    logic [3:0]           rsvd_63_60;
    logic [9:0]           cell_quota;  // 0 means no per-link limit
    logic [POL_IDX_W-1:0] policer;
    logic [SLOT_W-1:0]    slot;
    logic [3:0]           rsvd_31_28;
    logic [7:0]           dest_mask;
    logic [VL_TAG_W-1:0]  tag;
    logic                 rsvd_15;
    logic [1:0]           prio;
    logic [SM_IDX_W-1:0]  sm_bit;
    logic [1:0]           pcf_kind;
    logic [PORT_W-1:0]    in_port;
    logic [1:0]           cls;
    logic                 valid;
  } fl_vl_entry_t;

  typedef struct packed {
    logic [15:0]        rsvd_63_48;
    logic [SLOT_W-1:0]  slot;
    logic [CYCLE_W-1:0] cycle;
    logic [31:0]        offset;  // ns within the integration cycle
  } fl_sched_entry_t;

  typedef struct packed {
    logic [31:0] close_ns;
    logic [31:0] open_ns;
  } fl_slot_entry_t;

  typedef struct packed {
    logic [31:0] limit_ns;  // jitter tolerance
    logic [31:0] incr_ns;  // minimum interframe interval
  } fl_pol_entry_t;

  // CONFIGURATION, driven by the register block
  typedef struct packed {
    // control
    logic [1:0]                     role;
    logic                           high_integrity;
    logic [1:0]                     f;
    logic                           engine_en;
    logic [SM_IDX_W-1:0]            sm_index;
    logic [7:0]                     domain;
    logic [7:0]                     sync_priority;
    logic [15:0]                    pcf_ethertype;
    logic [31:0]                    marker;
    logic [15:0]                    pcf_vl_tx;
    logic [47:0]                    src_mac;
    logic [NUM_PORTS-1:0]           pcf_port_mask;
    logic [31:0]                    master_mask;
    // synchronization, in ns unless noted
    logic [31:0]                    obs_window;
    logic [31:0]                    dmax;
    logic [31:0]                    tco;
    logic [31:0]                    pi;
    logic [31:0]                    cycle_len;
    logic [CLUSTER_LEN_W-1:0]       cluster_len;
    logic [31:0]                    dispatch;
    logic [31:0]                    ca_offset;
    logic [31:0]                    cs_period;
    logic [31:0]                    listen_timeout;
    logic [31:0]                    ca_timeout;
    logic [MEMB_CNT_W-1:0]          int_threshold;
    logic [MEMB_CNT_W-1:0]          stable_threshold;
    logic [7:0]                     stable_cycles;
    logic [7:0]                     loss_cycles;
    logic [4:0]                     rate_shift;
    logic [31:0]                    rate_limit;  // 2^-28 ns per cycle
    logic [31:0]                    period;  // 2^-28 ns
    logic [PQ_CNT_W-1:0]            pq_port_limit;
    // switching
    logic [31:0]                    byte_time;  // ns x 2^16
    logic [7:0]                     tt_start_win;  // cycles
    logic [LEN_W:0]                 drr_quantum;  // bytes
    logic [CNT_CELLS_W-1:0]         tt_reserve;
    logic [CNT_CELLS_W-1:0]         quota_tt;
    logic [CNT_CELLS_W-1:0]         quota_rc;
    logic [CNT_CELLS_W-1:0]         quota_be;
    logic [NUM_PORTS-1:0][CNT_CELLS_W-1:0] port_quota_rc;
    logic [NUM_PORTS-1:0][CNT_CELLS_W-1:0] port_quota_be;
    logic [NUM_PORTS-1:0][31:0]     static_delay;  // ns
    logic [NUM_PORTS-1:0][1:0][SCHED_CNT_W-1:0] sched_count;  // [port][bank]
  } fl_cfg_t;

  // INTERNAL TRANSFERS
  // Register block to a table owner; the request is held until done
  typedef struct packed {
    logic        write;
    logic [1:0]  tbl;  // table within the owner
    logic [15:0] index;
    logic [63:0] wdata;
  } fl_tbl_req_t;

  localparam logic [1:0] TBL_FWD_VL = 2'd0;
  localparam logic [1:0] TBL_FWD_SLOT = 2'd1;
  localparam logic [1:0] TBL_FWD_POL = 2'd2;
  localparam logic [1:0] TBL_EGR_SCHED = 2'd0;

  typedef struct packed {
    logic                valid;
    logic [PORT_W-1:0]   port;  // ingress port of the frame
    logic [DROP_W-1:0]   reason;
    logic                vl_known;
    logic [VL_IDX_W-1:0] vl_idx;
  } fl_drop_ev_t;

  // Egress drop carried by a release, counted when the buffer manager takes it
  typedef enum logic [1:0] {
    REL_SENT    = 2'd0,
    REL_OVERRUN = 2'd1,
    REL_AGED    = 2'd2,
    REL_LATE    = 2'd3
  } fl_rel_drop_e;

  typedef struct packed {
    logic                hit;
    logic [DROP_W-1:0]   reason;  // when not hit
    fl_vl_entry_t        entry;
  } fl_lkup_rsp_t;

  // End-of-frame check: TT receive window or RC contract
  typedef struct packed {
    logic [1:0]           cls;
    logic [VL_IDX_W-1:0]  vl_idx;
    logic [SLOT_W-1:0]    slot;
    logic [POL_IDX_W-1:0] policer;
    fl_ctime_t            arr_ctime;  // first-beat stamp on the synchronized cycle time
    fl_time_t             arr_free;  // first-beat stamp on the free-running timer
    logic                 bank;  // table bank at the last beat
    logic                 synced;  // clock synchronized at the last beat
  } fl_chk_req_t;

  typedef struct packed {
    logic              ok;
    logic [DROP_W-1:0] reason;
  } fl_chk_rsp_t;

  typedef struct packed {
    logic [1:0]             cls;
    logic [VL_IDX_W-1:0]    vl_idx;
    logic [9:0]             cell_quota;
    logic                   first;  // head cell of a frame
    fl_cell_t               prev;  // previous cell to link from, when not first
  } fl_alloc_req_t;

  typedef struct packed {
    logic              ok;
    fl_cell_t          cell_idx;
    logic [DROP_W-1:0] reason;  // QUOTA or BUFFER_FULL
  } fl_alloc_rsp_t;

  typedef struct packed {
    fl_cell_t                cell_idx;
    logic [WORD_IDX_W-1:0]   word;
    logic [WORD_W-1:0]       data;
  } fl_wr_req_t;

  // Frame descriptor, one per queued frame
  typedef struct packed {
    fl_cell_t             head;
    logic [LEN_W-1:0]     length;
    logic [1:0]           cls;
    logic [PORT_W-1:0]    in_port;
    logic [VL_IDX_W-1:0]  vl_idx;
    logic                 pcf;  // transparent clock is patched at egress
    logic [1:0]           prio;
    logic [SLOT_W-1:0]    slot;
  } fl_desc_t;

  typedef struct packed {
    logic                  drop;  // release the chain instead of queuing
    logic [NCELLS_W-1:0]   ncells;  // cells held, 0 to 6
    logic [NUM_PORTS-1:0]  dest_mask;
    fl_desc_t              desc;
  } fl_commit_t;

  typedef struct packed {
    fl_cell_t              cell_idx;
    logic [WORD_IDX_W-1:0] word;
    logic                  tt;  // TT prefetch, served first
  } fl_rd_req_t;

  typedef struct packed {
    logic [WORD_W-1:0] data;
    fl_cell_t          next;  // link of the cell read
  } fl_rd_rsp_t;

  // PCF record from ingress to the protocol engine
  typedef struct packed {
    logic [PORT_W-1:0]   port;
    logic [VL_IDX_W-1:0] vl_idx;
    logic [3:0]          pcf_type;
    logic                from_cm;
    logic [CYCLE_W-1:0]  cycle;
    logic [31:0]         membership;
    logic [63:0]         cluster_time;
    fl_time_t            tr;
    logic [63:0]         tc;  // 48.16 ns
  } fl_pcf_rec_t;

  // Record released by the permanence queue
  typedef struct packed {
    logic [PORT_W-1:0]   port;
    logic [VL_IDX_W-1:0] vl_idx;
    logic [3:0]          pcf_type;
    logic [CYCLE_W-1:0]  cycle;
    logic [31:0]         membership;
    logic [63:0]         cluster_time;
    fl_time_t            tp;  // permanence point, free-running
  } fl_perm_rec_t;

  // Compressed PCF from the compression engine
  typedef struct packed {
    logic [3:0]            pcf_type;
    logic [CYCLE_W-1:0]    cycle;
    logic [31:0]           membership;
    logic [63:0]           cluster_time;
    logic [MEMB_CNT_W-1:0] count;
    fl_time_t              tcp;  // compression point, free-running
  } fl_cmp_pcf_t;

  // Engine PCF descriptor into the egress PCF queues
  typedef struct packed {
    logic [3:0]           pcf_type;
    logic [CYCLE_W-1:0]   cycle;
    logic [31:0]          membership;
    logic [63:0]          cluster_time;
    logic [63:0]          tc_stored;  // TC base minus reference time, 48.16 mod 2^64
    logic [NUM_PORTS-1:0] port_mask;
  } fl_pcf_desc_t;

  // Clock commands from the protocol engine
  typedef struct packed {
    logic [CYCLE_W-1:0] cycle;
    fl_ctime_t          ctime;
    logic [63:0]        cluster_time;
  } fl_clk_load_t;

  // REGISTER MAP, byte addresses
  localparam int APB_AW = 18;

  localparam logic [17:0] REG_ID = 18'h00000;
  localparam logic [17:0] REG_VERSION = 18'h00004;
  localparam logic [17:0] REG_CTRL = 18'h00008;
  localparam logic [17:0] REG_NODE = 18'h0000C;
  localparam logic [17:0] REG_PCF_ETYPE = 18'h00010;
  localparam logic [17:0] REG_MARKER = 18'h00014;
  localparam logic [17:0] REG_PCF_VL = 18'h00018;
  localparam logic [17:0] REG_SRC_MAC_LO = 18'h0001C;
  localparam logic [17:0] REG_SRC_MAC_HI = 18'h00020;
  localparam logic [17:0] REG_MASTER_MASK = 18'h00024;
  localparam logic [17:0] REG_PERIOD = 18'h00028;
  localparam logic [17:0] REG_PCF_PORTS = 18'h0002C;

  localparam logic [17:0] REG_OBS_WINDOW = 18'h00040;
  localparam logic [17:0] REG_DMAX = 18'h00044;
  localparam logic [17:0] REG_TCO = 18'h00048;
  localparam logic [17:0] REG_PI = 18'h0004C;
  localparam logic [17:0] REG_CYCLE_LEN = 18'h00050;
  localparam logic [17:0] REG_CLUSTER_LEN = 18'h00054;
  localparam logic [17:0] REG_DISPATCH = 18'h00058;
  localparam logic [17:0] REG_CA_OFFSET = 18'h0005C;
  localparam logic [17:0] REG_CS_PERIOD = 18'h00060;
  localparam logic [17:0] REG_LISTEN_TIMEOUT = 18'h00064;
  localparam logic [17:0] REG_CA_TIMEOUT = 18'h00068;
  localparam logic [17:0] REG_THRESH = 18'h0006C;
  localparam logic [17:0] REG_RATE = 18'h00070;
  localparam logic [17:0] REG_RATE_LIMIT = 18'h00074;
  localparam logic [17:0] REG_PQ_LIMIT = 18'h00078;

  localparam logic [17:0] REG_BYTE_TIME = 18'h00080;
  localparam logic [17:0] REG_TT_START_WIN = 18'h00084;
  localparam logic [17:0] REG_DRR_QUANTUM = 18'h00088;
  localparam logic [17:0] REG_TT_RESERVE = 18'h0008C;
  localparam logic [17:0] REG_QUOTA_TT = 18'h00090;
  localparam logic [17:0] REG_QUOTA_RC = 18'h00094;
  localparam logic [17:0] REG_QUOTA_BE = 18'h00098;

  localparam logic [17:0] REG_STATUS = 18'h000C0;
  localparam logic [17:0] REG_LAST_CORR = 18'h000C4;
  localparam logic [17:0] REG_MEMB_COUNTS = 18'h000C8;
  localparam logic [17:0] REG_CLIQUE_COUNT = 18'h000CC;
  localparam logic [17:0] REG_LOSS_COUNT = 18'h000D0;
  localparam logic [17:0] REG_CYCLE = 18'h000D4;
  localparam logic [17:0] REG_TIME_LO = 18'h000D8;
  localparam logic [17:0] REG_TIME_HI = 18'h000DC;
  localparam logic [17:0] REG_IRQ_STATUS = 18'h000E0;
  localparam logic [17:0] REG_IRQ_ENABLE = 18'h000E4;
  localparam logic [17:0] REG_SWAP = 18'h000E8;
  localparam logic [17:0] REG_SW_STEP = 18'h000EC;
  localparam logic [17:0] REG_RATE_TRIM = 18'h000F0;
  localparam logic [17:0] REG_FREE_CELLS = 18'h000F4;

  // Per-port registers at PORT_BASE + port x PORT_STRIDE
  localparam logic [17:0] REG_PORT_BASE = 18'h00100;
  localparam int PORT_STRIDE = 32;
  localparam logic [17:0] PREG_STATIC_DELAY = 18'h00;
  localparam logic [17:0] PREG_QUOTA = 18'h04;  // RC in 9:0, BE in 25:16
  localparam logic [17:0] PREG_SCHED_COUNT = 18'h08;  // bank 0 in 9:0, bank 1 in 25:16

  // Drop counters at DROP_BASE + port x 128 + reason x 4
  localparam logic [17:0] REG_DROP_BASE = 18'h00400;

  // Table windows, 8 bytes per entry
  localparam logic [17:0] WIN_VL = 18'h10000;  // 4096 entries
  localparam logic [17:0] WIN_SCHED = 18'h20000;  // port x 0x2000 + bank x 0x1000 + entry x 8
  localparam logic [17:0] WIN_SLOT = 18'h30000;  // bank x 0x800 + slot x 8
  localparam logic [17:0] WIN_POL = 18'h34000;  // bank x 0x2000 + policer x 8
  localparam logic [17:0] WIN_LINK_DROP = 18'h38000;  // 4096 counters x 4

  localparam logic [31:0] ID_VALUE = 32'h464C_5454;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

endpackage
