// =============================================================================
// dmd_pkg.sv : shared build parameters and types
// =============================================================================

`ifndef DMD_NSS_MAX
`define DMD_NSS_MAX 4
`endif
`ifndef DMD_K_MAX
`define DMD_K_MAX 16
`endif
`ifndef DMD_TONES
`define DMD_TONES 2048
`endif
`ifndef DMD_LLR_W
`define DMD_LLR_W 8
`endif
`ifndef DMD_NRX_MAX
`define DMD_NRX_MAX 8
`endif

package dmd_pkg;

  // ---------------------------------------------------------------------------
  // Build parameters
  // ---------------------------------------------------------------------------
  localparam int NSS_MAX = `DMD_NSS_MAX;
  localparam int K_MAX = `DMD_K_MAX;
  localparam int TONES = `DMD_TONES;
  localparam int LLR_W = `DMD_LLR_W;
  localparam int NRX_MAX = `DMD_NRX_MAX;

  localparam int NCTX = 4;

  // K above SLOT_K takes two slots
  localparam int SLOT_K = 8;
  localparam int PAR = (K_MAX < SLOT_K) ? K_MAX : SLOT_K;
  localparam int SLOTS_MAX = (K_MAX > SLOT_K) ? 2 : 1;
  localparam int NOFF = (NSS_MAX * (NSS_MAX - 1)) / 2;
  localparam int NOFF_A = (NOFF > 0) ? NOFF : 1;

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------
  localparam int CTX_W = 2;
  localparam int TONE_W = 11;
  localparam int GEN_W = 2;
  localparam int ADDR_W = 11;
  localparam int LEN_W = 12;
  localparam int NSS_W = 3;
  localparam int MOD_W = 3;
  localparam int K_W = 5;
  localparam int M_W = 4;
  localparam int BITS_MAX = 6;
  localparam int BITS_W = $clog2(BITS_MAX + 1);
  localparam int SLICE_W = BITS_MAX + 1;
  localparam int SLICE_RADIX = 8;
  localparam int SLICE_HITS = SLICE_RADIX - 1;
  localparam int LABEL_BITS = 12;
  localparam int MAP_W = 4;
  localparam int LVL_W = 7;
  localparam int H_W = 16;
  localparam int NRX_W = 4;
  localparam int C_F = 6;
  localparam int C_W = 26;
  localparam int RD_W = 23;
  localparam int RO_W = 24;
  localparam int Q_F = 16;
  localparam int Q_W = 18;
  localparam int N0_W = 32;
  localparam int SIGMA_W = 20;
  localparam int SH_W = 5;
  localparam int INV_W = 17;
  localparam int SCALE_W = 8;
  localparam int FACTOR_W = INV_W + SCALE_W;
  localparam int CLIP_W = 7;
  localparam int PED_W = 18;
  localparam int STATUS_W = 3;
  localparam int HOLD_W = 24;
  localparam int CHAN_DATA_W = NRX_MAX * 2 * H_W;
  localparam int VEC_DATA_W = NRX_MAX * 2 * H_W;
  localparam int CHAN_USER_W = CTX_W + TONE_W + GEN_W;
  localparam int VEC_USER_W = CTX_W + TONE_W + GEN_W + 1;
  localparam int PRIOR_DATA_W = NSS_MAX * LABEL_BITS * LLR_W;
  localparam int PRIOR_USER_W = CTX_W + TONE_W + GEN_W;
  localparam int PRIOR_DEPTH = 4;
  localparam int PRIOR_LATE_DEPTH = 4;
  localparam int PRIOR_OWED_W = 16;
  localparam int GAIN_W = 18;
  localparam int GAIN_F = 8;
  localparam int PCOST_W = 17;
  localparam int BAND_W = 21;
  localparam int STAT_W = 16;
  localparam int COUNT_W = 6;
  localparam int REG_W = 32;
  localparam int REG_OFS_W = 4;
  localparam int APB_ADDR_W = 12;
  localparam int APB_STRB_W = REG_W / 8;
  localparam int APB_PROT_W = 3;
  localparam int NBIN = 4;
  localparam int BIN_W = 2;
  localparam int THRESH_W = RD_W;
  localparam int KEY_W = PED_W + 1;
  localparam int SRC_PAR_W = $clog2(PAR);
  localparam int SRC_RANK_W = $clog2(K_MAX);
  localparam int SRC_W = 1 + SRC_PAR_W + SRC_RANK_W;

  localparam logic [N0_W-1:0] N0_MIN = 32'd16;
  localparam logic [PED_W-1:0] PED_MAX = {PED_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Odd multiples of a diagonal entry
  // ---------------------------------------------------------------------------
  // Entry o of a table holds (2 o + 1) r, up to 63 r
  localparam int ODD_LEVELS = 32;
  localparam int ODD_W = RD_W + 7;

  typedef logic [ODD_LEVELS-1:0][ODD_W-1:0] odd_table_t;

  // Multiple m r, m = 1..63, as an odd multiple shifted by the power of two in m
  function automatic logic [ODD_W-1:0] odd_multiple(input odd_table_t odd_table, input int m);
    int odd;
    int shift;
    if (m <= 0) begin
      return '0;
    end
    odd   = m;
    shift = 0;
    while ((odd % 2) == 0) begin
      odd   = odd / 2;
      shift = shift + 1;
    end
    return odd_table[(odd-1)/2] << shift;
  endfunction

  // ---------------------------------------------------------------------------
  // Latency budget
  // ---------------------------------------------------------------------------
  localparam int MERGE_LEVELS = $clog2(PAR);
  localparam int LAT_SEL = MERGE_LEVELS + ((K_MAX > SLOT_K) ? 2 : 0);
  // Store read: address register, then the RAM wrapper's read
  localparam int RAM_RD_LAT = 3;
  localparam int LAT_VIN = 1 + RAM_RD_LAT;
  localparam int LAT_ROT = (NRX_MAX > 4) ? 5 : 4;
  // Load copies of the slot valid into the rotation: one per stream, one for
  // the slot fields and lattice
  localparam int ROT_LOADS = NSS_MAX + 1;
  localparam int LAT_ENUM = 8;
  localparam int LAT_GATHER = 2;
  localparam int LAT_UPDATE = 2;
  // Between stages the slot fields and lattice run this far ahead of the
  // survivors. The next stage registers its diagonal and forms the diagonal
  // multiples during the update, so its first enumeration cycle is hidden.
  localparam int LAT_LEAD = 2;
  localparam int LAT_STAGE1 = LAT_ENUM + LAT_GATHER + LAT_SEL + LAT_UPDATE;
  localparam int LAT_STAGE = LAT_ENUM - 1 + LAT_SEL + LAT_GATHER + LAT_SEL + LAT_UPDATE;
  // Prior sums trail their survivors by LAT_PRIOR cycles at every stage
  localparam int LAT_PRIOR = 1;
  localparam int LAT_LLR = 10;
  localparam int LAT_OUT = 1;
  localparam int LATENCY    = LAT_VIN + LAT_ROT + LAT_STAGE1 + (NSS_MAX - 1) * LAT_STAGE
                              + LAT_LLR + LAT_OUT;

  // Output buffer: a credit taken at admission is counted again LATENCY +
  // CREDIT_RET cycles later, so D_OUT credits keep admission at one a cycle
  // with two to spare. Every buffered record holds a credit, so D_OUT entries
  // never overfill.
  localparam int CREDIT_RET = 2;
  localparam int D_OUT = LATENCY + CREDIT_RET + 2;
  localparam int D_OUT_W = $clog2(D_OUT + 1);

  // ---------------------------------------------------------------------------
  // Record beat
  // ---------------------------------------------------------------------------
  localparam int REC_BITS = NSS_MAX * LABEL_BITS * (LLR_W + 1);
  localparam int REC_DATA_W = ((REC_BITS + 7) / 8) * 8;
  localparam int REC_PAD_W = REC_DATA_W - REC_BITS;
  localparam int REC_USER_W = CTX_W + TONE_W + GEN_W + STATUS_W + 3 * STAT_W + BIN_W;

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CTX_EMPTY = 2'd0,
    CTX_READY = 2'd1,
    CTX_DRAIN = 2'd2,
    CTX_WRITE = 2'd3
  } ctx_state_e;

  typedef enum logic [STATUS_W-1:0] {
    ST_OK         = 3'd0,
    ST_NOCHAN     = 3'd1,
    ST_STALE      = 3'd2,
    ST_RANGE      = 3'd3,
    ST_HOLD       = 3'd4,
    ST_PRIOR      = 3'd5,
    // Inside the pipeline only: the PRIOR record of a tuser mismatch on a
    // vector that was admitted OK and is in flight. The output buffer shows
    // it as PRIOR and returns its in-flight count.
    ST_PRIOR_LIVE = 3'd6
  } rec_status_e;

  // Status as the record stream shows it
  function automatic rec_status_e record_status(rec_status_e status);
    return (status == ST_PRIOR_LIVE) ? ST_PRIOR : status;
  endfunction

  // ---------------------------------------------------------------------------
  // Scalars
  // ---------------------------------------------------------------------------
  typedef logic signed [LVL_W-1:0] level_t;
  typedef logic signed [C_W-1:0] cterm_t;
  typedef logic [PED_W-1:0] ped_t;

  typedef struct packed {
    logic signed [H_W-1:0] im;
    logic signed [H_W-1:0] re;
  } cpx16_t;

  typedef struct packed {
    logic signed [RO_W-1:0] im;
    logic signed [RO_W-1:0] re;
  } roff_t;

  typedef struct packed {
    logic signed [Q_W-1:0] im;
    logic signed [Q_W-1:0] re;
  } qh_t;

  // ---------------------------------------------------------------------------
  // Context mode, as programmed and as committed
  // ---------------------------------------------------------------------------
  // Adaptive bins 1 to 3, [bin - 1]. Bin 0 is the mode's own K and M.
  typedef struct packed {
    logic                          on;
    logic [NBIN-2:0][THRESH_W-1:0] thresh;
    logic [NBIN-2:0][K_W-1:0]      k;
    logic [NBIN-2:0][M_W-1:0]      m;
  } adapt_mode_t;

  typedef struct packed {
    adapt_mode_t                      adapt;
    logic [NSS_W-1:0]                 nss;
    logic [NRX_W-1:0]                 nrx;
    logic [3:0][MOD_W-1:0]            mods;
    logic [K_W-1:0]                   k;
    logic [M_W-1:0]                   m;
    logic [N0_W-1:0]                  n0;
    logic [SIGMA_W-1:0]               sigma;
    logic [SH_W-1:0]                  ped_shift;
    logic [INV_W-1:0]                 n0_inv;
    logic [SCALE_W-1:0]               llr_scale;
    logic [CLIP_W-1:0]                clip;
    logic                             ext;
    logic [GAIN_W-1:0]                gain;
    logic [LABEL_BITS-1:0][MAP_W-1:0] label_map;
    logic [LABEL_BITS-1:0]            label_inv;
    logic [ADDR_W-1:0]                base;
    logic [LEN_W-1:0]                 length;
  } ctx_mode_t;

  // ---------------------------------------------------------------------------
  // Channel path
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CTX_W-1:0]                  ctx;
    logic [ADDR_W-1:0]                 addr;
    logic                              last;
    logic [NSS_W-1:0]                  nss;
    logic [NRX_W-1:0]                  nrx;
    logic [3:0][MOD_W-1:0]             mods;
    logic [SIGMA_W-1:0]                sigma;
    cpx16_t [NSS_MAX-1:0][NRX_MAX-1:0] h;
  } qrd_tone_t;

  // Lattice terms of one tone, as detection needs them
  typedef struct packed {
    logic [NSS_MAX-1:0][1:0]       perm;
    logic [NSS_MAX-1:0][MOD_W-1:0] mods;
    logic [NSS_MAX-1:0][RD_W-1:0]  rdiag;
    roff_t [NOFF_A-1:0]            roff;
  } lattice_t;

  // Detection mode of one tone, chosen by its bin
  typedef struct packed {
    logic [BIN_W-1:0] bin;
    logic [K_W-1:0]   k;
    logic [M_W-1:0]   m;
  } tone_mode_t;

  // Active fields of a context that the QR unit's output stage reads
  typedef struct packed {
    adapt_mode_t       adapt;
    logic [K_W-1:0]    k;
    logic [M_W-1:0]    m;
    logic [ADDR_W-1:0] base;
  } qrd_mode_t;

  typedef struct packed {
    tone_mode_t                     tmode;
    lattice_t                       lat;
    qh_t [NSS_MAX-1:0][NRX_MAX-1:0] qh;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  // ---------------------------------------------------------------------------
  // Vector path
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [TONE_W-1:0] tone;
    logic [GEN_W-1:0]  gen;
    logic              last;
    rec_status_e       status;
    logic [BIN_W-1:0]  bin;
  } vtag_t;

  typedef struct packed {
    logic [NSS_W-1:0] nss;
    logic [K_W-1:0]   k;
    logic [M_W-1:0]   m;
    logic [SH_W-1:0]  ped_shift;
  } dmode_t;

  typedef struct packed {
    logic [FACTOR_W-1:0]              llr_factor;
    logic [CLIP_W-1:0]                clip;
    logic                             ext;
    logic [LABEL_BITS-1:0][MAP_W-1:0] label_map;
    logic [LABEL_BITS-1:0]            label_inv;
  } lmode_t;

  typedef struct packed {
    logic   valid;
    logic   two_slot;
    logic   second;
    vtag_t  tag;
    dmode_t dmode;
    lmode_t lmode;
  } slot_meta_t;

  // Slot mode and layer kinds along a detection stage
  typedef struct packed {
    logic              valid;
    logic              two_slot;
    logic              second;
    logic [K_W-1:0]    k;
    logic [SH_W-1:0]   shift;
    logic [BITS_W-1:0] bits;
    logic              re_zf;
    logic              im_zf;
    logic              bypass;
  } stage_ctl_t;

  // Survivor record, [position][axis] with axis 0 the Re layer
  typedef struct packed {
    logic                      valid;
    ped_t                      ped;
    level_t [NSS_MAX-1:0][1:0] sym;
    cterm_t [NSS_MAX-1:0][1:0] c;
  } surv_t;

  // Zero-forcing penalty plus prior change of one flipped bit, signed. PED_MAX
  // or more stands for the ceiling.
  typedef logic signed [BAND_W-1:0] band_t;

  // Penalty band of one survivor, [position][axis][label bit, MSB first]
  typedef band_t [NSS_MAX-1:0][1:0][BITS_MAX-1:0] zfpen_t;

  // Penalty band of one stage, [survivor][axis][label bit]
  typedef band_t [PAR-1:0][1:0][BITS_MAX-1:0] pen_band_t;

  // ---------------------------------------------------------------------------
  // A priori input
  // ---------------------------------------------------------------------------
  // Tag fields in their tuser order, context in the low bits
  typedef struct packed {
    logic [GEN_W-1:0]  gen;
    logic [TONE_W-1:0] tone;
    logic [CTX_W-1:0]  ctx;
  } prior_tag_t;

  // Prior of one natural bit: hard decision and cost in PED units
  typedef struct packed {
    logic               h;
    logic [PCOST_W-1:0] cost;
  } apri_pair_t;

  // Priors of one position, [axis][label bit, MSB first]
  typedef apri_pair_t [1:0][BITS_MAX-1:0] apri_pos_t;

  // ---------------------------------------------------------------------------
  // LLR minimum search
  // ---------------------------------------------------------------------------
  typedef logic [KEY_W-1:0] llr_key_t;

  // One entry per natural bit: [position][axis][label bit, MSB first]
  typedef logic [NSS_MAX-1:0][1:0][BITS_MAX-1:0] llr_bits_t;
  typedef llr_key_t [NSS_MAX-1:0][1:0][BITS_MAX-1:0] llr_keys_t;

  // Smallest key of each natural bit at 0 and at 1
  typedef struct packed {
    llr_keys_t l0;
    llr_keys_t l1;
  } llr_hyp_t;

  typedef struct packed {
    logic [NSS_MAX-1:0][1:0]       perm;
    logic [NSS_MAX-1:0][MOD_W-1:0] mods;
  } llr_lat_t;

  // Result of one vector, with the label bits of its best candidate and the
  // priors of its natural bits
  typedef struct packed {
    slot_meta_t              meta;
    llr_lat_t                lat;
    llr_hyp_t                hyp;
    llr_bits_t               best;
    apri_pos_t [NSS_MAX-1:0] pair;
  } llr_min_t;

  // Label bits per axis of a modulation code
  function automatic int unsigned axis_bits(logic [MOD_W-1:0] mod);
    return (mod > MOD_W'(BITS_MAX - 1)) ? BITS_MAX : int'(mod) + 1;
  endfunction

  typedef struct packed {
    logic [NSS_MAX-1:0][LABEL_BITS-1:0]            hard;
    logic [NSS_MAX-1:0][LABEL_BITS-1:0][LLR_W-1:0] llr;
  } rec_data_t;

  typedef struct packed {
    vtag_t              tag;
    rec_data_t          data;
    logic [COUNT_W-1:0] sat_count;
    logic [COUNT_W-1:0] clip_count;
  } llr_rec_t;

endpackage
