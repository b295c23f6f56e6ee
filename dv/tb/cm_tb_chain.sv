// =============================================================================
// cm_tb_chain.sv : collars, bus stages and macro models of a table
// =============================================================================

module cm_tb_chain
  import cm_mbist_pkg::*;
  import cm_tb_cfg_pkg::*;
#(
    parameter cm_mem_table_t    TABLE       = '0,
    parameter cm_tb_stage_map_t STAGE_AFTER = '{default: STAGE_NONE}
) (
    input logic clk_i,
    input logic rst_ni,

    // Controller side of the bus
    input  cm_tbus_sel_t              sel_i,
    input  cm_tbus_req_t              req_i,
    output logic         [DATA_W-1:0] rdata_o,

    // Collar resets and functional ports
    input  logic [NUM_MEMS-1:0]             collar_rst_ni,
    input  logic [NUM_MEMS-1:0]             func_ce_i,
    input  logic [NUM_MEMS-1:0]             func_we_i,
    input  logic [NUM_MEMS-1:0][ADDR_W-1:0] func_addr_i,
    input  logic [NUM_MEMS-1:0][DATA_W-1:0] func_wdata_i,
    output logic [NUM_MEMS-1:0][DATA_W-1:0] func_rdata_o,

    // Bus probes
    output logic [NUM_MEMS-1:0][7:0] seg_sel_o,
    output logic [NUM_MEMS-1:0][1:0] seg_cmd_o
);

  // ===========================================================================
  // Stage check
  // ===========================================================================
  for (genvar i = 0; i < NUM_MEMS; i++) begin : g_stage_check
    if (TABLE[i].present && (int'(TABLE[i].stages) != stage_cycles(STAGE_AFTER, i))) begin : g_bad
      $error(
          "memory %0d: stages field %0d, bus stages add %0d",
          i,
          TABLE[i].stages,
          stage_cycles(
              STAGE_AFTER, i
          )
      );
    end
  end

  // ===========================================================================
  // Positions
  // ===========================================================================
  // Position i holds collar i when present. sel_at and req_at are what collar
  // i sees; ret_out is its return toward the controller and ret_in the return
  // arriving from the positions behind it.
  cm_tbus_sel_t              sel_at [NUM_MEMS];
  cm_tbus_req_t              req_at [NUM_MEMS];
  logic         [DATA_W-1:0] ret_in [NUM_MEMS];
  logic         [DATA_W-1:0] ret_out[NUM_MEMS];

  assign sel_at[0] = sel_i;
  assign req_at[0] = req_i;
  assign rdata_o   = ret_out[0];

  for (genvar i = 0; i < NUM_MEMS; i++) begin : g_pos
    assign seg_sel_o[i] = sel_at[i];
    assign seg_cmd_o[i] = req_at[i].cmd;

    // Memory
    if (TABLE[i].present) begin : g_mem
      localparam cm_mem_cfg_t CFG = TABLE[i];
      localparam int unsigned W = 32'(CFG.width);
      localparam int unsigned A = 32'(CFG.addr_bits);

      logic                    mem_ce;
      logic                    mem_we;
      logic [A-1:0]            mem_addr;
      logic [W-1:0]            mem_wdata;
      logic [W-1:0]            mem_rdata;
      logic [  1:0]            mem_row_en;
      logic [  1:0][ROW_W-1:0] mem_row;
      logic [  1:0]            mem_io_en;
      logic [  1:0][ IO_W-1:0] mem_io_pos;
      logic [W-1:0]            func_rdata;

      cm_mbist_collar #(
          .MEM_ID(i),
          .CFG   (CFG)
      ) u_collar (
          .clk_i       (clk_i),
          .rst_ni      (collar_rst_ni[i]),
          .func_ce_i   (func_ce_i[i]),
          .func_we_i   (func_we_i[i]),
          .func_addr_i (func_addr_i[i][A-1:0]),
          .func_wdata_i(func_wdata_i[i][W-1:0]),
          .func_rdata_o(func_rdata),
          .tbus_sel_i  (sel_at[i]),
          .tbus_req_i  (req_at[i]),
          .ret_i       (ret_in[i]),
          .ret_o       (ret_out[i]),
          .mem_ce_o    (mem_ce),
          .mem_we_o    (mem_we),
          .mem_addr_o  (mem_addr),
          .mem_wdata_o (mem_wdata),
          .mem_rdata_i (mem_rdata),
          .mem_row_en_o(mem_row_en),
          .mem_row_o   (mem_row),
          .mem_io_en_o (mem_io_en),
          .mem_io_pos_o(mem_io_pos)
      );

      cm_tb_macro #(
          .MEM_ID(i),
          .CFG   (CFG)
      ) u_macro (
          .clk_i           (clk_i),
          .ce_i            (mem_ce),
          .we_i            (mem_we),
          .addr_i          (mem_addr),
          .wdata_i         (mem_wdata),
          .rdata_o         (mem_rdata),
          .row_en_i        (mem_row_en),
          .row_i           (mem_row),
          .io_en_i         (mem_io_en),
          .io_pos_i        (mem_io_pos),
          .mon_sel_i       (sel_at[i]),
          .mon_req_i       (req_at[i]),
          .mon_rst_ni      (collar_rst_ni[i]),
          .mon_func_ce_i   (func_ce_i[i]),
          .mon_func_we_i   (func_we_i[i]),
          .mon_func_addr_i (func_addr_i[i][A-1:0]),
          .mon_func_wdata_i(func_wdata_i[i][W-1:0])
      );

      assign func_rdata_o[i] = DATA_W'(func_rdata);
    end else begin : g_absent
      assign ret_out[i]      = ret_in[i];
      assign func_rdata_o[i] = '0;
    end

    // Link toward the next position
    if (i == NUM_MEMS - 1) begin : g_end
      assign ret_in[i] = '0;
    end else if (STAGE_AFTER[i] != STAGE_NONE) begin : g_stage
      cm_mbist_tbus_stage #(
          .REQ_STAGE(STAGE_AFTER[i] == STAGE_REQ_RET)
      ) u_stage (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .sel_i (sel_at[i]),
          .req_i (req_at[i]),
          .sel_o (sel_at[i+1]),
          .req_o (req_at[i+1]),
          .ret_i (ret_out[i+1]),
          .ret_o (ret_in[i])
      );
    end else begin : g_wire
      assign sel_at[i+1] = sel_at[i];
      assign req_at[i+1] = req_at[i];
      assign ret_in[i]   = ret_out[i+1];
    end
  end

endmodule
