// Shared configuration, field widths, tables and unit-boundary structs.
package lst_pkg;

  localparam int unsigned LAYERS = 6;

  // CONFIGURATION
  typedef struct packed {
    int unsigned bin_count;        // bins per layer bitmap
    int unsigned road_count;       // roads per engine, two per map entry
    int unsigned window_size;      // aligned window width
    int unsigned hit_count;        // hits kept per layer and event
    int unsigned cand_count;       // candidates per dedup event buffer
    int unsigned eta_count;
    int unsigned coef_w;
    int unsigned lanes;            // encoder lanes per engine
    // Two road queue entries pass one road a cycle. More would only let a lane
    // take seed hits while its expand is behind, and dispatch favours low lanes.
    int unsigned road_fifo_depth;  // pse -> expand, per lane
    int unsigned seed_fifo_depth;  // expand -> project
    int unsigned cand_fifo_depth;  // project -> fit
    int unsigned egress_rows;      // track rows in the egress buffer
    int unsigned proj_ways;        // projection ways per engine
    logic [LAYERS-1:0][2:0] read_copies;  // store read copies, layer 1 at index 0
    bit          fit_en;
    bit          rz_en;
    bit          dedup_en;
  } lst_cfg_t;

  // Store read copies, layer 6 first
  localparam logic [LAYERS-1:0][2:0] COPIES_LAYERS_1_2 = {3'd1, 3'd1, 3'd1, 3'd1, 3'd2, 3'd2};
  localparam logic [LAYERS-1:0][2:0] COPIES_THREE = {3'd3, 3'd3, 3'd3, 3'd3, 3'd3, 3'd3};

  localparam lst_cfg_t CFG_DEFAULT = '{
      bin_count: 512,
      road_count: 128,
      window_size: 128,
      hit_count: 128,
      cand_count: 128,
      eta_count: 4,
      coef_w: 18,
      lanes: 4,
      road_fifo_depth: 2,
      seed_fifo_depth: 8,
      cand_fifo_depth: 4,
      egress_rows: 384,
      proj_ways: 1,
      read_copies: COPIES_LAYERS_1_2,
      fit_en: 1'b1,
      rz_en: 1'b1,
      dedup_en: 1'b1
  };

  // The other shipped builds differ from the default only in these fields
  function automatic lst_cfg_t build_of(input bit fit_en, input bit rz_en, input bit dedup_en,
                                        input int unsigned proj_ways,
                                        input logic [LAYERS-1:0][2:0] read_copies);
    lst_cfg_t cfg = CFG_DEFAULT;
    cfg.fit_en      = fit_en;
    cfg.rz_en       = rz_en;
    cfg.dedup_en    = dedup_en;
    cfg.proj_ways   = proj_ways;
    cfg.read_copies = read_copies;
    return cfg;
  endfunction

  localparam lst_cfg_t CFG_MINIMAL = build_of(1'b0, 1'b0, 1'b0, 6, COPIES_THREE);

  // Builds that leave out one of the three stages
  localparam lst_cfg_t CFG_NO_FIT = build_of(1'b0, 1'b1, 1'b1, 1, COPIES_LAYERS_1_2);
  localparam lst_cfg_t CFG_NO_RZ = build_of(1'b1, 1'b0, 1'b1, 6, COPIES_THREE);
  localparam lst_cfg_t CFG_NO_DEDUP = build_of(1'b1, 1'b1, 1'b0, 1, COPIES_LAYERS_1_2);

  // Unit-by-unit layout runs use this one
  localparam lst_cfg_t CFG_LAYOUT = '{
      bin_count: 256,
      road_count: 64,
      window_size: 64,
      hit_count: 128,
      cand_count: 128,
      eta_count: 4,
      coef_w: 18,
      lanes: 4,
      road_fifo_depth: 2,
      seed_fifo_depth: 8,
      cand_fifo_depth: 4,
      egress_rows: 384,
      proj_ways: CFG_DEFAULT.proj_ways,  // as in the default build
      read_copies: {3'd1, 3'd2, 3'd2, 3'd1, 3'd2, 3'd2},
      fit_en: 1'b1,
      rz_en: 1'b1,
      dedup_en: 1'b1
  };

  // Small sizes for the SymbiYosys proofs
  localparam lst_cfg_t CFG_FORMAL = '{
      bin_count: 16,
      road_count: 8,
      window_size: 8,
      hit_count: 8,
      cand_count: 8,
      eta_count: 4,
      coef_w: 18,
      lanes: 2,
      road_fifo_depth: 2,
      seed_fifo_depth: 2,
      cand_fifo_depth: 2,
      egress_rows: 24,
      proj_ways: 1,
      read_copies: {3'd1, 3'd2, 3'd2, 3'd1, 3'd2, 3'd2},
      fit_en: 1'b1,
      rz_en: 1'b1,
      dedup_en: 1'b1
  };

  // Gate-level test of the whole top: the minimal build's stages at sizes
  // that a simulator can take as a netlist. The bins reach a projected hit
  // at bin 50, the window holds map positions up to 31, and the candidate
  // buffer holds the ten candidates of the test's largest event.
  localparam lst_cfg_t CFG_NETLIST = '{
      bin_count: 64,
      road_count: 8,
      window_size: 32,
      hit_count: 8,
      cand_count: 16,
      eta_count: 4,
      coef_w: 18,
      lanes: 2,
      road_fifo_depth: 2,
      seed_fifo_depth: 2,
      cand_fifo_depth: 2,
      egress_rows: 16,
      proj_ways: 1,
      read_copies: {3'd1, 3'd1, 3'd1, 3'd1, 3'd1, 3'd1},
      fit_en: 1'b0,
      rz_en: 1'b0,
      dedup_en: 1'b0
  };

  // Gate-level test of the default build's stages at the sizes of
  // CFG_NETLIST. With the R-z filter and duplicate removal the test's largest
  // event brings four candidates to the buffer.
  localparam lst_cfg_t CFG_NETLIST_FULL = '{
      bin_count: CFG_NETLIST.bin_count,
      road_count: CFG_NETLIST.road_count,
      window_size: CFG_NETLIST.window_size,
      hit_count: CFG_NETLIST.hit_count,
      cand_count: 8,
      eta_count: CFG_NETLIST.eta_count,
      coef_w: CFG_NETLIST.coef_w,
      lanes: CFG_NETLIST.lanes,
      road_fifo_depth: CFG_NETLIST.road_fifo_depth,
      seed_fifo_depth: CFG_NETLIST.seed_fifo_depth,
      cand_fifo_depth: CFG_NETLIST.cand_fifo_depth,
      egress_rows: CFG_NETLIST.egress_rows,
      proj_ways: CFG_NETLIST.proj_ways,
      read_copies: CFG_NETLIST.read_copies,
      fit_en: 1'b1,
      rz_en: 1'b1,
      dedup_en: 1'b1
  };

  // FIELD WIDTHS
  // Port structs are sized for the default build. Smaller builds use the
  // low part of each field, so every build shares one set of structs.
  localparam int unsigned PHI_W = 16;
  localparam int unsigned Z_W = 12;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned BIN_W = 9;
  localparam int unsigned ID_W = 7;
  localparam int unsigned CNT_W = 8;  // 0..128
  localparam int unsigned POS_W = 7;  // window position
  localparam int unsigned ROAD_W = 7;
  localparam int unsigned ENTRIES = 64;  // map entries per engine
  localparam int unsigned VER_W = 8;
  localparam int unsigned COEF_W = 18;
  localparam int unsigned COEF_FRAC = 12;  // every coefficient is Q5.12 signed
  localparam int unsigned PAR_W = 18;  // track parameter
  localparam int unsigned RES_W = 18;  // residual
  localparam int unsigned CHI_W = 16;
  localparam int unsigned BASE_W = 12;  // signed aligned base bin
  localparam int unsigned RATIO_W = 16;  // unsigned Q2.14
  localparam int unsigned RATIO_FRAC = 14;
  localparam int unsigned OFFSET_W = 11;  // signed
  localparam int unsigned FIT_SETS = 64;
  localparam int unsigned FIT_INPUTS = 12;  // phi and z residual per layer
  localparam int unsigned FIT_ROW_W = FIT_INPUTS * COEF_W;
  localparam int unsigned APB_AW = 16;
  localparam int unsigned HALT_W = 16;
  localparam int unsigned ITEM_W = 10;  // item number within a seed hit
  localparam int unsigned ITEM_LIMIT = 2 ** ITEM_W - 1;  // items a seed hit may pass
  localparam int unsigned MINHIT_DROP_W = 3;  // minimum-hit drops a cycle, up to P

  typedef logic [PHI_W-1:0] phi_t;
  typedef logic signed [Z_W-1:0] z_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [BIN_W-1:0] bin_t;
  typedef logic [ID_W-1:0] hit_id_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [VER_W-1:0] ver_t;
  typedef logic [MINHIT_DROP_W-1:0] drop_count_t;

  // A header 1 to TAG_OLD tags behind the tag owning its buffer is refused
  // as old, so a late header is refused until the tag 18 on takes its
  // buffer, well past the seven events that the block holds at once (four
  // waiting and three started).
  localparam int unsigned TAG_OLD = 16;
  typedef logic [ITEM_W-1:0] item_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [PAR_W-1:0] par_t;
  typedef logic signed [BASE_W-1:0] base_t;

  // INPUT WORD
  typedef enum logic [1:0] {
    WORD_HIT     = 2'd0,
    WORD_HEADER  = 2'd1,
    WORD_TRAILER = 2'd2,
    WORD_INVALID = 2'd3
  } lst_word_e;

  localparam int unsigned IN_PHI_LSB = 0;
  localparam int unsigned IN_Z_LSB = 16;
  localparam int unsigned IN_TAG_LSB = 28;
  localparam int unsigned IN_TYPE_LSB = 62;

  // OUTPUT WORDS
  // Word type in bits 63:61
  localparam logic [2:0] OUT_HEADER = 3'd1;
  localparam logic [2:0] OUT_TRACK0 = 3'd2;
  localparam logic [2:0] OUT_TRACK1 = 3'd3;
  localparam logic [2:0] OUT_TRACK2 = 3'd4;
  localparam logic [2:0] OUT_TRAILER = 3'd7;

  // HIT
  typedef struct packed {
    hit_id_t id;
    bin_t    bin;
    phi_t    phi;
    z_t      z;
  } lst_hit_t;

  // Ingest to store
  typedef struct packed {
    logic    buf_sel;
    bin_t    bin;
    hit_id_t id;
    phi_t    phi;
    z_t      z;
  } lst_fill_t;

  // Ingest to event sequencer, one per header, trailer or forced close
  typedef enum logic [1:0] {
    ING_OPEN  = 2'd0,  // header accepted
    ING_CLOSE = 2'd1,  // trailer seen
    ING_ABORT = 2'd2   // closed as malformed
  } lst_ing_evt_e;

  typedef struct packed {
    lst_ing_evt_e kind;
    tag_t         tag;
    cnt_t         hits;       // accepted hits, valid on close and abort
    logic         truncated;  // a 129th hit was dropped
  } lst_ing_evt_t;

  // Store bin read, bins K and K-1 in one request
  typedef struct packed {
    bin_t bin;     // K
    logic rd_k;
    logic rd_km1;
  } lst_rdreq_t;

  // Hits come back bin K-1 first, newest first within a bin
  typedef struct packed {
    lst_hit_t hit;
    logic     last;
  } lst_rdrsp_t;

  // Projection reads take up to one hit of each parity bank a cycle, in no
  // set order. Lane readers use hit 0 only, one hit a cycle in bin order.
  typedef struct packed {
    logic [1:0]     valid;  // per bank, even bins at index 0
    lst_hit_t [1:0] hit;
    logic           last;   // last response of the read
  } lst_rdpair_t;

  // EVENT CONTEXT
  typedef struct packed {
    tag_t              tag;
    ver_t              version;
    logic              buf_sel;
    logic              malformed;
    logic              cut;          // cut before processing started
    logic [LAYERS-1:0] layer_bad;    // malformed per layer
    logic [LAYERS-1:0] layer_trunc;  // 129th hit per layer
    cnt_t [LAYERS-1:0] hits;
  } lst_evctx_t;

  // SEED LOOP AND ENGINE STREAMS
  typedef struct packed {
    cnt_t     seed_idx;  // loop index, 0..127
    lst_hit_t hit;
  } lst_seed_t;

  typedef struct packed {
    lst_seed_t seed;
    base_t     base_x;
    base_t     base_y;
  } lst_seedctx_t;

  typedef struct packed {
    lst_seedctx_t      ctx;
    logic [ROAD_W-1:0] road;
    logic              last;  // last road of this seed hit
  } lst_road_t;

  typedef struct packed {
    par_t curv;
    par_t phi0;
    par_t z0;
    par_t tanl;
  } lst_par_t;

  // expand lane -> seed-parameter stage
  typedef struct packed {
    cnt_t              seed_idx;
    logic [ROAD_W-1:0] road;
    logic              last;      // last item of this seed hit
    logic              none;      // no triplet, only closes the seed hit
    item_t             item;      // production number, the item count when none
    logic              overflow;  // closing: the seed hit passed ITEM_LIMIT items
    lst_hit_t          hit_s;
    lst_hit_t          hit_x;
    lst_hit_t          hit_y;
    bin_t              ka;
    bin_t              kb;
    bin_t              kc;
  } lst_triplet_t;

  // seed-parameter stage -> project
  typedef struct packed {
    cnt_t              seed_idx;
    logic [ROAD_W-1:0] road;
    logic              last;      // last item of this seed hit
    logic              none;      // no triplet, only closes the seed hit
    item_t             item;      // production number, the item count when none
    logic              overflow;  // closing: the seed hit passed ITEM_LIMIT items
    lst_hit_t          hit_s;
    lst_hit_t          hit_x;
    lst_hit_t          hit_y;
    bin_t              ka;
    bin_t              kb;
    bin_t              kc;
    lst_par_t          par;
  } lst_trip_t;

  // CANDIDATES AND MARKERS
  // Layer index 0..5 stands for layers 1..6.
  localparam int unsigned DEDUP_BUFFERS = 3;  // events started and not yet emitted

  typedef struct packed {
    logic                 engine;    // 0 A, 1 B
    cnt_t                 seed_idx;
    item_t                item;
    logic [ROAD_W-1:0]    road;
    bin_t                 ka;
    bin_t                 kb;
    bin_t                 kc;
    lst_par_t             par;
    logic [CHI_W-1:0]     chi2;
    logic [LAYERS-1:0]    mask;
    hit_id_t [LAYERS-1:0] id;
    phi_t [LAYERS-1:0]    phi;
    z_t [LAYERS-1:0]      z;
  } lst_cand_t;

  typedef struct packed {
    logic cut;         // event cut while processing
    logic cand_trunc;  // a candidate found the dedup buffer full
    logic egr_trunc;   // a track found the egress buffer full
    logic item_trunc;  // a seed hit passed ITEM_LIMIT items
  } lst_tflags_t;

  typedef struct packed {
    lst_evctx_t             ctx;
    cnt_t [1:0]             prefix;       // per engine, A at index 0
    cnt_t [1:0]             seeds;        // seed hits looped
    logic [1:0][HALT_W-1:0] halts;
    cnt_t [1:0]             noroad;       // seed hits with no road
    logic [1:0][15:0]       loop_cycles;  // first to last seed hit dispatched
    cnt_t                   cands;        // candidates that reached dedup
    cnt_t                   tracks;       // tracks written to egress
    lst_tflags_t            flags;
  } lst_mark_t;

  typedef enum logic [1:0] {
    ITEM_CAND  = 2'd0,
    ITEM_START = 2'd1,
    ITEM_END   = 2'd2
  } lst_item_e;

  // Engine, fit, dedup and egress stream item. START and END markers
  // frame every event, malformed and cut ones included.
  typedef struct packed {
    lst_item_e kind;
    lst_cand_t cand;
    lst_mark_t mark;
  } lst_item_t;

  // TABLES
  typedef struct packed {
    phi_t       phi_low;
    phi_t       phi_high;
    logic [2:0] shift;
  } lst_ing_tab_t;

  typedef struct packed {
    logic [RATIO_W-1:0]         ratio;
    logic signed [OFFSET_W-1:0] offset;
    logic                       reverse;
  } lst_align_tab_t;

  typedef struct packed {
    logic             pos_en;
    logic             neg_en;
    logic [POS_W-1:0] first_x;
    logic [3:0]       mask_x;
    logic [POS_W-1:0] first_y;
    logic [3:0]       mask_y;
  } lst_map_entry_t;

  typedef struct packed {
    logic signed [15:0] drx;  // R_X - R_S
    logic signed [15:0] dry;  // R_Y - R_S
    logic [31:0]        tol;
  } lst_rz_tab_t;

  // Linear prediction of a layer's phi and z from track parameters
  typedef struct packed {
    coef_t c_curv;
    coef_t c_phi0;
    logic signed [19:0] off_phi;
    coef_t c_z0;
    coef_t c_tanl;
    logic signed [15:0] off_z;
  } lst_pred_t;

  typedef struct packed {
    lst_pred_t      pred;
    logic [2:0]     bin_range;  // bins read each side of the predicted one
    phi_t           win_phi;
    logic [Z_W-1:0] win_z;
  } lst_proj_tab_t;

  // Parameter j from inputs S, X, Y; phi for curv and phi0, z for z0 and tanl
  typedef coef_t [3:0][2:0] lst_seed_coef_t;

  typedef struct packed {
    lst_align_tab_t [1:0]         align;      // X at index 0, Y at 1
    lst_map_entry_t [ENTRIES-1:0] map;
    lst_seed_coef_t               seed_coef;
    lst_rz_tab_t                  rz;
    lst_proj_tab_t [2:0]          proj;       // projection layers in ascending order
    logic [2:0]                   min_hits;
    lst_ing_tab_t [LAYERS-1:0]    ing;        // copy of the binning of every layer
  } lst_eng_tab_t;

  typedef struct packed {
    lst_pred_t [LAYERS-1:0]  pred;
    logic [LAYERS-1:0][15:0] w_phi;
    logic [LAYERS-1:0][15:0] w_z;
    logic [4:0]              chi_shift;
    logic [CHI_W-1:0]        chi_cut;
    logic [2:0][PAR_W-2:0]   eta_thr;    // on |tanl|, ascending
    logic                    bank;       // coefficient bank in use
  } lst_fit_tab_t;

  typedef struct packed {
    logic [2:0] dup_n;  // shared hits that make a duplicate, 1..6
  } lst_dedup_tab_t;

  // Fit coefficient row access from the register block
  typedef struct packed {
    logic                 write;  // 1 write, 0 read
    logic                 bank;
    logic [5:0]           set;
    logic [1:0]           param;
    logic [FIT_ROW_W-1:0] data;
  } lst_coef_req_t;

  // COUNTER INPUTS
  // Egress reports one per event as its trailer is written or the event
  // is dropped whole.
  typedef struct packed {
    logic      dropped;  // no room for header and trailer
    lst_mark_t mark;
  } lst_evstat_t;

  // STORE READERS
  // A layer's readers are its own engine's lanes (X and Y layers only),
  // then the other engine's projection ways. Lanes alternate over the read
  // copies from copy 0 and ways from the last copy down, because dispatch
  // favours the low lanes and the low copies would otherwise carry more.
  function automatic int unsigned reader_copy(input int unsigned copies, input int unsigned lanes,
                                              input int unsigned reader);
    if (reader < lanes) return reader % copies;
    return copies - 1 - (reader - lanes) % copies;
  endfunction

  // REGISTER MAP (byte addresses)
  localparam logic [APB_AW-1:0] REG_ID = 16'h0000;
  localparam logic [APB_AW-1:0] REG_IP_VERSION = 16'h0004;
  localparam logic [APB_AW-1:0] REG_CTRL = 16'h0008;
  localparam logic [APB_AW-1:0] REG_STATUS = 16'h000C;
  localparam logic [APB_AW-1:0] REG_COMMIT = 16'h0010;
  localparam logic [APB_AW-1:0] REG_SCRATCH = 16'h0014;
  localparam logic [APB_AW-1:0] REG_FIT_CMD = 16'h0018;
  localparam logic [APB_AW-1:0] REG_CONFIG = 16'h001C;

  localparam logic [APB_AW-1:0] REG_EV_BASE = 16'h0100;  // last-event snapshot
  localparam logic [APB_AW-1:0] REG_TOT_BASE = 16'h0180;  // saturating totals

  localparam logic [APB_AW-1:0] REG_ING_BASE = 16'h0200;  // 16 bytes per layer
  localparam logic [APB_AW-1:0] REG_FIT_BASE = 16'h0300;
  localparam logic [APB_AW-1:0] REG_FIT_STAGE = 16'h0400;  // 12 coefficient words
  localparam logic [APB_AW-1:0] REG_ENG_BASE = 16'h1000;  // 0x1000 per engine
  localparam logic [APB_AW-1:0] REG_ENG_MAP = 16'h0800;  // offset inside engine

  localparam logic [31:0] ID_VALUE = 32'h4C53_5446;
  localparam logic [31:0] IP_VERSION_VALUE = 32'h0001_0000;

endpackage
