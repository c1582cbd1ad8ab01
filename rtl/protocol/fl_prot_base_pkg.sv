// Internal types and constants of the protocol state machine.
package fl_prot_base_pkg;
  import fl_pkg::*;

  localparam int KEY_W = 48;  // wrap-aware time key, 32.16 ns
  localparam int ORDER_DEPTH = PQ_DEPTH + 1;  // records plus the correction marker
  localparam int CMP_DEPTH = 8;  // compressed PCFs waiting for their tcp, plus one marker
  localparam int LATE_NS = 256;  // an IN is not sent later than this after the dispatch point
  localparam int ARM_LEAD_NS = 64;  // the correction marker is placed this long ahead
  localparam int SETTLE_CYCLES = 4;  // clock outputs show a command after this many cycles

  // Entry of an ordered set: a PCF or the correction marker of a cycle
  typedef struct packed {
    logic                marker;
    logic                skip;          // marker of a cycle whose correction point is not evaluated
    logic [PORT_W-1:0]   port;
    logic [VL_IDX_W-1:0] vl_idx;
    logic [3:0]          pcf_type;
    logic [CYCLE_W-1:0]  cycle;
    logic [31:0]         membership;
    logic [63:0]         cluster_time;
  } fl_prot_item_t;

  // Event at the processing stage, with its point converted to both time bases
  typedef struct packed {
    fl_prot_item_t         item;
    fl_time_t              tp;         // tcp at a CM
    fl_toff_t              ctime_at;   // cycle time at tp
    logic [CTIME_W-1:0]    load_base;  // TS - tp; a load adds the free-running time of its cycle
    logic [63:0]           ca_ref;     // tp + CA offset
    logic [MEMB_CNT_W-1:0] count;      // membership bits within the master mask
    logic                  enough;     // count reaches the integrate threshold
    logic                  in_window;  // current cycle and cluster time, within TS +- PI
    logic                  ca_match;   // within PI of the expected compressed CA
  } fl_prot_event_t;

  // Result of a correction point
  typedef struct packed {
    logic                  best_valid;
    logic [MEMB_CNT_W-1:0] sync_count;
    logic [MEMB_CNT_W-1:0] async_count;
    fl_toff_t              step;
    logic [CYCLE_W-1:0]    best_cycle;
    logic [31:0]           best_membership;
    logic [63:0]           best_cluster_time;
    logic [63:0]           best_tp;
    logic                  async_valid;
    logic                  async_enough;
    logic [CYCLE_W-1:0]    async_cycle;
    logic [63:0]           async_cluster_time;
    logic [CTIME_W-1:0]    async_load_base;
  } fl_prot_eval_t;

  // Dispatch request; the descriptor gets tc_stored = base + offset - ref_time
  typedef struct packed {
    logic [3:0]         pcf_type;
    logic [CYCLE_W-1:0] cycle;
    logic [31:0]        membership;
    logic [63:0]        cluster_time;
    logic [63:0]        base;
    logic [63:0]        offset;
    logic [63:0]        ref_time;
    logic               relay;         // relayed CS, whose TC limit is 2 Dmax
  } fl_prot_req_t;

  // Load request; the clock command adds the free-running time to load_base
  typedef struct packed {
    logic [CYCLE_W-1:0] cycle;
    logic [63:0]        cluster_time;
    logic [CTIME_W-1:0] load_base;
  } fl_prot_load_t;

endpackage
