// =============================================================================
// cm_repair_pkg.sv : repair value shared by the MBIST and fuse blocks
// =============================================================================

package cm_repair_pkg;

  localparam int unsigned REPAIR_ROW_W = 14;
  localparam int unsigned REPAIR_IO_W  = 8;
  localparam int unsigned REPAIR_W     = 48;

  // Two spare rows and two IO shifts, in the order of the fuse record's use
  // mask: row 0, row 1, IO shift 0, IO shift 1
  typedef struct packed {
    logic [1:0][REPAIR_IO_W-1:0]  io_pos;
    logic [1:0]                   io_en;
    logic [1:0][REPAIR_ROW_W-1:0] row;
    logic [1:0]                   row_en;
  } cm_repair_t;

endpackage
