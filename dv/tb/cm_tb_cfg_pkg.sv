// =============================================================================
// cm_tb_cfg_pkg.sv : memory tables and bus stages of the testbench
// =============================================================================

package cm_tb_cfg_pkg;

  import cm_mbist_pkg::*;

  // ===========================================================================
  // Bus stage placement
  // ===========================================================================
  typedef enum logic [1:0] {
    STAGE_NONE    = 2'd0,
    STAGE_RET     = 2'd1,
    STAGE_REQ_RET = 2'd2
  } cm_tb_stage_e;

  // Entry i is the stage between collar i and collar i + 1
  typedef cm_tb_stage_e [NUM_MEMS-1:0] cm_tb_stage_map_t;

  // ===========================================================================
  // Test table
  // ===========================================================================
  // The C++ test table must hold the same entries; the testbench compares the
  // two at time zero.
  function automatic cm_mem_table_t test_mem_table();
    cm_mem_table_t t;
    t     = '0;
    t[0]  = mem_entry(8, 0, 8, 1, 0, 1'b1, 'h05a, 'h0);
    t[2]  = mem_entry(9, 1, 36, 2, 0, 1'b0, 'h0c3, 'h1);
    t[6]  = mem_entry(10, 2, 64, 3, 1, 1'b1, 'h0a5, 'h2);
    t[11] = mem_entry(8, 3, 128, 1, 1, 1'b0, 'h013, 'h5);
    t[19] = mem_entry(9, 2, 256, 2, 3, 1'b1, 'h06c, 'h3);
    t[31] = mem_entry(12, 3, 16, 3, 3, 1'b0, 'h1b5, 'h6);
    return t;
  endfunction

  function automatic cm_tb_stage_map_t test_stage_after();
    cm_tb_stage_map_t s;
    for (int i = 0; i < NUM_MEMS; i++) begin
      s[i] = STAGE_NONE;
    end
    s[3]  = STAGE_RET;
    s[15] = STAGE_REQ_RET;
    return s;
  endfunction

  // A stage after every eighth collar, return channel only
  function automatic cm_tb_stage_map_t chip_stage_after();
    cm_tb_stage_map_t s;
    for (int i = 0; i < NUM_MEMS; i++) begin
      s[i] = STAGE_NONE;
    end
    s[7]  = STAGE_RET;
    s[15] = STAGE_RET;
    s[23] = STAGE_RET;
    return s;
  endfunction

  localparam cm_mem_table_t TEST_MEM_TABLE = test_mem_table();
  localparam cm_tb_stage_map_t TEST_STAGE_AFTER = test_stage_after();
  localparam cm_tb_stage_map_t CHIP_STAGE_AFTER = chip_stage_after();

  // ===========================================================================
  // Stage cycles
  // ===========================================================================
  // Round-trip cycles added by the stages between the controller and collar
  // mem; must equal the table's stages field
  function automatic int unsigned stage_cycles(cm_tb_stage_map_t after, int unsigned mem);
    int unsigned n;
    n = 0;
    for (int unsigned j = 0; j < mem; j++) begin
      case (after[j])
        STAGE_RET:     n += 1;
        STAGE_REQ_RET: n += 2;
        default:       ;
      endcase
    end
    return n;
  endfunction

endpackage
