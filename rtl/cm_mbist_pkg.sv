// =============================================================================
// cm_mbist_pkg.sv : shared types of the MBIST controller and collars
// =============================================================================

package cm_mbist_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_MEMS      = 32;
  localparam int unsigned MEM_ID_W      = 5;
  localparam int unsigned ADDR_W        = 14;
  localparam int unsigned DATA_W        = 256;
  localparam int unsigned ROW_W         = cm_repair_pkg::REPAIR_ROW_W;
  localparam int unsigned COL_W         = 3;
  localparam int unsigned IO_W          = cm_repair_pkg::REPAIR_IO_W;
  localparam int unsigned PCOL_W        = 9;
  localparam int unsigned WIDTH_W       = 9;

  localparam int unsigned MAX_BKG       = 9;
  localparam int unsigned BKG_W         = 4;
  localparam int unsigned ELEM_W        = 6;
  localparam int unsigned MAX_OPS       = 8;
  localparam int unsigned RPOS_W        = 3;
  localparam int unsigned RCNT_W        = 4;

  localparam int unsigned UCODE_DEPTH   = 64;
  localparam int unsigned UCODE_AW      = 6;
  localparam int unsigned UCODE_W       = 5;
  localparam int unsigned PAUSE_W       = 24;

  localparam int unsigned MAX_RT        = 8;
  localparam int unsigned PIPE_EXTRA    = 3;
  localparam int unsigned MAX_INFLIGHT  = MAX_RT + PIPE_EXTRA;
  localparam int unsigned INFLIGHT_W    = 4;

  localparam int unsigned CAM_DEPTH     = 16;
  localparam int unsigned CAM_AW        = 4;
  localparam int unsigned FSTORE_DEPTH  = 8;
  localparam int unsigned SYM_W         = 8;

  localparam int unsigned APB_AW        = 12;
  localparam int unsigned APB_DW        = 32;
  localparam int unsigned CNT_W         = 32;
  localparam logic [31:0] BLOCK_ID      = 32'h434D_0100;

  // ---------------------------------------------------------------------------
  // Memory table
  // ---------------------------------------------------------------------------
  // Physical row = swap of row bits 0 and 1 (when row_swap) XOR row_xor.
  // Physical column = logical column XOR col_xor.
  typedef struct packed {
    logic               present;
    logic [3:0]         addr_bits;
    logic [1:0]         col_bits;
    logic [WIDTH_W-1:0] width;
    logic [1:0]         latency;
    logic [1:0]         stages;
    logic               row_swap;
    logic [ROW_W-1:0]   row_xor;
    logic [COL_W-1:0]   col_xor;
  } cm_mem_cfg_t;

  typedef cm_mem_cfg_t [NUM_MEMS-1:0] cm_mem_table_t;

  function automatic cm_mem_cfg_t mem_entry(int unsigned addr_bits, int unsigned col_bits,
                                            int unsigned width, int unsigned latency,
                                            int unsigned stages, bit row_swap,
                                            int unsigned row_xor, int unsigned col_xor);
    cm_mem_cfg_t e;
    e.present   = 1'b1;
    e.addr_bits = 4'(addr_bits);
    e.col_bits  = 2'(col_bits);
    e.width     = WIDTH_W'(width);
    e.latency   = 2'(latency);
    e.stages    = 2'(stages);
    e.row_swap  = row_swap;
    e.row_xor   = ROW_W'(row_xor);
    e.col_xor   = COL_W'(col_xor);
    return e;
  endfunction

  // log2(W)+1 backgrounds, log2 rounded up
  function automatic int unsigned num_backgrounds(logic [WIDTH_W-1:0] width);
    int unsigned bits;
    bits = 0;
    while ((1 << bits) < int'(width)) begin
      bits++;
    end
    return bits + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Run configuration and status
  // ---------------------------------------------------------------------------
  typedef enum logic {
    MODE_PRODUCTION = 1'b0,
    MODE_ANALYSIS   = 1'b1
  } cm_mode_e;

  typedef enum logic {
    ALG_ROM   = 1'b0,
    ALG_STORE = 1'b1
  } cm_alg_e;

  typedef struct packed {
    logic [PAUSE_W-1:0]  pause_len;
    logic [NUM_MEMS-1:0] mem_en;
    logic                spare_en;
    logic                repair_en;
    cm_alg_e             alg;
    cm_mode_e            mode;
  } cm_cfg_t;

  typedef enum logic [3:0] {
    PH_IDLE    = 4'd0,
    PH_CHECK   = 4'd1,
    PH_SELECT  = 4'd2,
    PH_MAIN    = 4'd3,
    PH_SPARE_A = 4'd4,
    PH_SPARE_B = 4'd5,
    PH_ANALYZE = 4'd6,
    PH_REPAIR  = 4'd7,
    PH_VERIFY  = 4'd8,
    PH_RELEASE = 4'd9
  } cm_phase_e;

  typedef enum logic [1:0] {
    RES_UNTESTED = 2'd0,
    RES_PASS     = 2'd1,
    RES_REPAIRED = 2'd2,
    RES_FAIL     = 2'd3
  } cm_result_e;

  // Error causes, one bit each
  localparam int unsigned ERR_W            = 5;
  localparam int unsigned ERR_NO_END       = 0;
  localparam int unsigned ERR_EMPTY_ELEM   = 1;
  localparam int unsigned ERR_LONG_ELEM    = 2;
  localparam int unsigned ERR_PAUSE_IN_ELEM= 3;
  localparam int unsigned ERR_NO_MEMORY    = 4;

  typedef struct packed {
    logic [ERR_W-1:0]    err;
    cm_phase_e           phase;
    logic [MEM_ID_W-1:0] cur_mem;
    logic                aborted;
    logic                go;
    logic                done;
    logic                busy;
  } cm_status_t;

  // ---------------------------------------------------------------------------
  // Microcode
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    UC_END   = 2'd0,
    UC_ELEM  = 2'd1,
    UC_READ  = 2'd2,
    UC_WRITE = 2'd3
  } cm_uc_code_e;

  // ELEM: arg[0] order (1 down), arg[1] stepping (1 fast row), arg[2] pause
  // READ and WRITE: arg[0] data polarity
  typedef struct packed {
    logic [2:0]  arg;
    cm_uc_code_e code;
  } cm_uc_word_t;

  localparam int unsigned UC_ARG_DOWN     = 0;
  localparam int unsigned UC_ARG_FAST_ROW = 1;
  localparam int unsigned UC_ARG_PAUSE    = 2;
  localparam int unsigned UC_ARG_POL      = 0;

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    OP_NONE  = 2'd0,
    OP_READ  = 2'd1,
    OP_WRITE = 2'd2
  } cm_op_kind_e;

  typedef enum logic [1:0] {
    RUN_MAIN    = 2'd0,
    RUN_SPARE_A = 2'd1,
    RUN_SPARE_B = 2'd2,
    RUN_VERIFY  = 2'd3
  } cm_run_e;

  typedef enum logic {
    ORDER_UP   = 1'b0,
    ORDER_DOWN = 1'b1
  } cm_order_e;

  typedef enum logic {
    STEP_FAST_COL = 1'b0,
    STEP_FAST_ROW = 1'b1
  } cm_step_e;

  // Sequencer to address generator, one per cycle. rlast: reads of the element
  // minus one; first: first operation of the element (counter loads its start);
  // adv: last operation at this address (counter steps after it); last_elem:
  // last element with operations in the pass.
  typedef struct packed {
    cm_op_kind_e       kind;
    logic              pol;
    logic [BKG_W-1:0]  bkg;
    cm_run_e           run;
    logic [ELEM_W-1:0] elem;
    logic [RPOS_W-1:0] rpos;
    logic [RPOS_W-1:0] rlast;
    cm_order_e         order;
    cm_step_e          step;
    logic              first;
    logic              adv;
    logic              last_elem;
  } cm_seq_op_t;

  // Operation tag: travels with the operation to the comparator
  typedef struct packed {
    cm_op_kind_e       kind;
    logic              pol;
    logic [BKG_W-1:0]  bkg;
    cm_run_e           run;
    logic [ELEM_W-1:0] elem;
    logic [RPOS_W-1:0] rpos;
    logic [RPOS_W-1:0] rlast;
    logic              elem_end;
    logic              pass_end;
    logic              spare_row;
    logic              spare_idx;
    logic [ROW_W-1:0]  prow;
    logic [COL_W-1:0]  pcol;
  } cm_op_tag_t;

  // ---------------------------------------------------------------------------
  // Test bus
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    OVR_NONE    = 2'd0,
    OVR_SPARE_A = 2'd1,
    OVR_SPARE_B = 2'd2,
    OVR_FUNC    = 2'd3
  } cm_override_e;

  typedef struct packed {
    logic                test_en;
    logic [MEM_ID_W-1:0] mem_id;
    cm_override_e        ovr;
  } cm_tbus_sel_t;

  typedef enum logic [1:0] {
    CMD_IDLE   = 2'd0,
    CMD_READ   = 2'd1,
    CMD_WRITE  = 2'd2,
    CMD_REPAIR = 2'd3
  } cm_tbus_cmd_e;

  typedef struct packed {
    cm_tbus_cmd_e       cmd;
    logic [ADDR_W-1:0]  addr;
    logic [DATA_W-1:0]  data;
  } cm_tbus_req_t;

  // ---------------------------------------------------------------------------
  // Repair
  // ---------------------------------------------------------------------------
  localparam int unsigned REPAIR_W = cm_repair_pkg::REPAIR_W;

  typedef cm_repair_pkg::cm_repair_t cm_repair_t;

  typedef struct packed {
    cm_repair_t          repair;
    cm_result_e          status;
    logic [MEM_ID_W-1:0] mem_id;
  } cm_signature_t;

  // ---------------------------------------------------------------------------
  // Comparator outputs
  // ---------------------------------------------------------------------------
  // One per compared operation, in operation order
  typedef struct packed {
    logic              valid;
    logic              read;
    logic              fail;
    logic              elem_end;
    logic              pass_end;
    cm_run_e           run;
    logic [BKG_W-1:0]  pass;
    logic [ELEM_W-1:0] elem;
    logic [RPOS_W-1:0] rpos;
    logic [RPOS_W-1:0] rlast;
    logic [ROW_W-1:0]  prow;
    logic [COL_W-1:0]  pcol;
    logic [DATA_W-1:0] syndrome;
  } cm_cmp_out_t;

  // Fail summary for the analyzer, one per failing read
  typedef struct packed {
    logic              valid;
    cm_run_e           run;
    logic              spare_row;
    logic              spare_idx;
    logic [ROW_W-1:0]  prow;
    logic [1:0]        count;
    logic [PCOL_W-1:0] pos0;
    logic [PCOL_W-1:0] pos1;
  } cm_fsum_t;

  // Analyzer result
  typedef struct packed {
    logic                  repairable;
    logic                  needs_repair;
    logic [3:0]            bad_spares;
    logic [1:0]            row_used;
    logic [1:0][ROW_W-1:0] row;
    logic [1:0]            io_used;
    logic [1:0][IO_W-1:0]  io;
  } cm_bira_result_t;

  // ---------------------------------------------------------------------------
  // Syndrome CAM to exporter
  // ---------------------------------------------------------------------------
  // One closed entry, or with group_end set a token that ends the element's
  // group (no entry attached)
  typedef struct packed {
    logic              group_end;
    logic              partial;
    logic [BKG_W-1:0]  pass;
    logic [ELEM_W-1:0] elem;
    logic [RPOS_W-1:0] rlast;
    logic [ROW_W-1:0]  prow;
    logic [COL_W-1:0]  pcol;
    logic [MAX_OPS-1:0] mask;
    logic [CAM_AW-1:0] entry;
  } cm_cam_rec_t;

endpackage
