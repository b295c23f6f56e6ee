// =============================================================================
// cm_fuse_pkg.sv : types and session format of the repair-fuse controller
// =============================================================================

package cm_fuse_pkg;

  import cm_repair_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_MEMS     = 32;
  localparam int unsigned MEM_ID_W     = 5;
  localparam int unsigned FUSE_BITS    = 2048;
  localparam int unsigned WORD_W       = 8;
  localparam int unsigned WORD_BIT_W   = 3;

  localparam int unsigned APB_AW       = 12;
  localparam int unsigned APB_DW       = 32;
  localparam logic [31:0] BLOCK_ID     = 32'h434D_4601;

  // ---------------------------------------------------------------------------
  // Session format
  // ---------------------------------------------------------------------------
  // Header at the session's first bit: marker, void bit, length. Fields are
  // stored least significant bit first at ascending bit addresses, except the
  // CRC, which is stored from its bit 15 down.
  localparam int unsigned MARKER_W     = 4;
  localparam int unsigned VOID_POS     = 4;
  localparam int unsigned LEN_POS      = 5;
  localparam int unsigned LEN_W        = 11;
  localparam int unsigned HEADER_W     = 16;
  localparam int unsigned CRC_W        = 16;
  localparam logic [15:0] CRC_POLY     = 16'h1021;
  localparam logic [15:0] CRC_INIT     = 16'hFFFF;
  localparam int unsigned MIN_LEN      = HEADER_W;
  localparam int unsigned MIN_DATA_LEN = HEADER_W + CRC_W;
  localparam int unsigned MAX_LEN      = (1 << LEN_W) - 1;

  // Record: memory ID, use mask, then the fields that the mask names
  localparam int unsigned REC_MASK_W   = 4;
  localparam int unsigned REC_HEAD_W   = MEM_ID_W + REC_MASK_W;
  localparam int unsigned USE_ROW0     = 0;
  localparam int unsigned USE_ROW1     = 1;
  localparam int unsigned USE_IO0      = 2;
  localparam int unsigned USE_IO1      = 3;

  typedef struct packed {
    logic [LEN_W-1:0]    length;
    logic                void_bit;
    logic [MARKER_W-1:0] marker;
  } cm_fuse_header_t;

  // ---------------------------------------------------------------------------
  // Fuse table
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       present;
    logic [3:0] row_bits;
    logic [3:0] io_bits;
  } cm_fuse_cfg_t;

  typedef cm_fuse_cfg_t [NUM_MEMS-1:0] cm_fuse_table_t;

  function automatic cm_fuse_cfg_t fuse_entry(int unsigned row_bits, int unsigned io_bits);
    cm_fuse_cfg_t e;
    e.present  = 1'b1;
    e.row_bits = 4'(row_bits);
    e.io_bits  = 4'(io_bits);
    return e;
  endfunction

  // Repair value with every disabled field and every bit above the memory's
  // widths cleared
  function automatic cm_repair_t canonical(cm_repair_t value, cm_fuse_cfg_t cfg);
    cm_repair_t c;
    c = '0;
    c.row_en = value.row_en;
    c.io_en  = value.io_en;
    for (int unsigned i = 0; i < 2; i++) begin
      for (int unsigned b = 0; b < REPAIR_ROW_W; b++) begin
        c.row[i][b] = value.row_en[i] && (b < 32'(cfg.row_bits)) && value.row[i][b];
      end
      for (int unsigned b = 0; b < REPAIR_IO_W; b++) begin
        c.io_pos[i][b] = value.io_en[i] && (b < 32'(cfg.io_bits)) && value.io_pos[i][b];
      end
    end
    return c;
  endfunction

  // Record length in bits
  function automatic int unsigned record_len(cm_repair_t value, cm_fuse_cfg_t cfg);
    int unsigned row_len;
    int unsigned io_len;
    row_len = 32'(cfg.row_bits);
    io_len  = 32'(cfg.io_bits);
    return REC_HEAD_W
         + (value.row_en[0] ? row_len : 0)
         + (value.row_en[1] ? row_len : 0)
         + (value.io_en[0] ? io_len : 0)
         + (value.io_en[1] ? io_len : 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Signature input status, the MBIST's result codes
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SIG_UNTESTED     = 2'd0,
    SIG_PASS         = 2'd1,
    SIG_REPAIRED     = 2'd2,
    SIG_UNREPAIRABLE = 2'd3
  } cm_sig_status_e;

  // ---------------------------------------------------------------------------
  // Timing registers
  // ---------------------------------------------------------------------------
  localparam int unsigned T_READ_W  = 8;
  localparam int unsigned T_PGM_W   = 16;
  localparam int unsigned LIMIT_W   = 4;

  typedef struct packed {
    logic [LIMIT_W-1:0]  pulse_limit;
    logic [T_PGM_W-1:0]  hold;
    logic [T_PGM_W-1:0]  setup;
    logic [T_PGM_W-1:0]  pulse;
    logic [T_READ_W-1:0] read;
  } cm_fuse_timing_t;

  // ---------------------------------------------------------------------------
  // Commands and error causes
  // ---------------------------------------------------------------------------
  // CMD register bits; each is a one-cycle request from the register port
  typedef struct packed {
    logic raw_start;
    logic abort_req;
    logic distribute_req;
    logic program_start;
    logic load_start;
  } cm_fuse_cmd_t;

  localparam int unsigned ERR_W            = 9;
  localparam int unsigned ERR_NO_SUPPLY    = 0;
  localparam int unsigned ERR_FORMAT       = 1;
  localparam int unsigned ERR_NO_FIT       = 2;
  localparam int unsigned ERR_CRC          = 3;
  localparam int unsigned ERR_PROGRAM      = 4;
  localparam int unsigned ERR_CLOSED       = 5;
  localparam int unsigned ERR_UNREPAIRABLE = 6;
  localparam int unsigned ERR_ABSENT       = 7;
  localparam int unsigned ERR_BUSY         = 8;

  typedef logic [ERR_W-1:0] cm_fuse_err_t;

  // ---------------------------------------------------------------------------
  // Sequence status, controller to register port
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    SEQ_IDLE    = 3'd0,
    SEQ_LOAD    = 3'd1,
    SEQ_PROGRAM = 3'd2,
    SEQ_RAW     = 3'd3
  } cm_fuse_seq_e;

  // Outcome of the last PROGRAM
  typedef enum logic [2:0] {
    PGM_NONE     = 3'd0,
    PGM_OK       = 3'd1,
    PGM_NOTHING  = 3'd2,
    PGM_REFUSED  = 3'd3,
    PGM_FAILED   = 3'd4,
    PGM_ABORTED  = 3'd5
  } cm_fuse_pgm_result_e;

  typedef struct packed {
    logic [WORD_W-1:0]   raw_data;
    logic                raw_valid;
    logic [LEN_W-1:0]    last_len;
    logic [11:0]         append_ptr;
    cm_fuse_pgm_result_e pgm_result;
    logic                format_lock;
    logic                closed;
    logic                discarded;
    logic                stray_end;
    logic                pending;
    logic                load_ok;
    logic                load_done;
    cm_fuse_seq_e        seq;
  } cm_fuse_status_t;

  // Counter events, one cycle each
  typedef struct packed {
    logic       raw_end;
    logic       program_end;
    logic       load_end;
    logic       load_start;
    logic       session;
    logic [5:0] records;
    logic       pulse;
    logic       retry;
    logic       unrepairable;
  } cm_fuse_event_t;

  // ---------------------------------------------------------------------------
  // Image entry as seen on the image port
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       pending;
    logic       dirty;
    logic       valid;
    cm_repair_t value;
  } cm_fuse_entry_t;

  // ---------------------------------------------------------------------------
  // Macro sequencer operations
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    MAC_READ    = 3'd0,
    MAC_MARGIN  = 3'd1,
    MAC_ENABLE  = 3'd2,
    MAC_PROGRAM = 3'd3,
    MAC_DISABLE = 3'd4
  } cm_fuse_mac_op_e;

  typedef enum logic [1:0] {
    MAC_DONE      = 2'd0,
    MAC_FAIL      = 2'd1,
    MAC_NO_SUPPLY = 2'd2,
    MAC_STOPPED   = 2'd3
  } cm_fuse_mac_result_e;

  // ---------------------------------------------------------------------------
  // Word jobs of the controller's sequencer
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    JOB_HEAD   = 3'd0,  // read the 16 header bits at P
    JOB_BLANK  = 3'd1,  // look for ones from P to the end of the range
    JOB_LENGTH = 3'd2,  // program the void and length bits of the header at P
    JOB_MARKER = 3'd3,  // program the marker of the header at P
    JOB_VOID   = 3'd4,  // program the void bit at P
    JOB_BODY   = 3'd5,  // program the encoder's bits from P + 16
    JOB_MAC    = 3'd6   // one macro operation
  } cm_fuse_job_e;

endpackage
