// Types shared by the ingress submodules.
package fl_ing_defs_pkg;
  import fl_pkg::*;

  // SIZES
  localparam int STAGE_DEPTH = 64;  // staging FIFO, beats
  localparam int STAGE_AW = 6;
  localparam int STAGE_CNT_W = 7;  // 0..64
  localparam int MAX_FRAME_WORDS = MAX_FRAME_CELLS * WORDS_PER_CELL;
  localparam int FRAME_WORD_W = 6;  // word index within a frame

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              user;
    logic              bank;    // table bank at the handshake, used from the last beat
    logic              synced;  // clock synchronized at the handshake
  } fl_ing_beat_t;

  typedef struct packed {
    fl_time_t  free;
    fl_ctime_t ctime;
  } fl_ing_stamp_t;

  // Lookup result, reduced to the fields ingress acts on
  typedef struct packed {
    logic                 hit;
    logic [DROP_W-1:0]    reason;
    logic [1:0]           cls;
    logic [1:0]           pcf_kind;
    logic [SM_IDX_W-1:0]  sm_bit;
    logic [1:0]           prio;
    logic [NUM_PORTS-1:0] dest_mask;
    logic [SLOT_W-1:0]    slot;
    logic [POL_IDX_W-1:0] policer;
    logic [9:0]           cell_quota;
  } fl_ing_vl_t;

  // Gathered buffer word
  typedef struct packed {
    logic [WORD_W-1:0] data;
    logic [63:0]       tc_lane;   // rewritten TC, frame byte order
    logic              first;     // word 0 of a frame
    logic              last;      // last entry of a frame
    logic              has_data;  // clear on the end entry of an oversize frame
    logic              lookup;    // a lookup was sent for this frame
  } fl_ing_word_t;

  // Per-frame summary from the parser
  typedef struct packed {
    fl_ing_stamp_t      stamp;
    logic [VL_ID_W-1:0] vl_id;
    logic               lookup;
    logic               bank;            // table bank at the last beat
    logic               synced;          // clock synchronized at the last beat
    logic               mac_error;
    logic               runt;
    logic               oversize;
    logic [LEN_W-1:0]   length;
    logic               fields_ok;       // PCF checks that need no VL entry
    logic               outside_mask;    // membership outside the master mask
    logic               tc_over;         // TC above Dmax
    logic               tc_over_double;  // TC above 2 Dmax
    logic               is_cs;
    logic [3:0]         pcf_type;
    logic [CYCLE_W-1:0] cycle;
    logic [31:0]        membership;
    logic [63:0]        cluster_time;
    logic [63:0]        tc;
  } fl_ing_frame_t;

  // Per-frame result from the cell writer
  typedef struct packed {
    fl_ing_vl_t          vl;
    logic                refused;
    logic [DROP_W-1:0]   refuse_reason;
    fl_cell_t            head;
    logic [NCELLS_W-1:0] ncells;
  } fl_ing_store_t;

endpackage
