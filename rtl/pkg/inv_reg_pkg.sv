// =============================================================================
// inv_reg_pkg.sv : AXI4-Lite register offsets and fields
// =============================================================================

package inv_reg_pkg;

  localparam int unsigned ADDR_W = 12;

  // "INV" and the release
  localparam logic [ 3:0] VERSION_MAJOR = 4'd1;
  localparam logic [ 3:0] VERSION_MINOR = 4'd0;
  localparam logic [31:0] ID_VALUE      = {24'h494E56, VERSION_MAJOR, VERSION_MINOR};

  // ===========================================================================
  // Global
  // ===========================================================================

  localparam logic [ADDR_W-1:0] REG_ID          = 12'h000;
  localparam logic [ADDR_W-1:0] REG_CONFIG      = 12'h004;
  localparam logic [ADDR_W-1:0] REG_STATUS      = 12'h008;
  localparam logic [ADDR_W-1:0] REG_IRQ_STATUS  = 12'h00C;
  localparam logic [ADDR_W-1:0] REG_IRQ_ENABLE  = 12'h010;
  localparam logic [ADDR_W-1:0] REG_ERROR       = 12'h014;
  localparam logic [ADDR_W-1:0] REG_DB_REFUSED  = 12'h018;
  localparam logic [ADDR_W-1:0] REG_AGE_TICK    = 12'h01C;
  localparam logic [ADDR_W-1:0] REG_RESERVE     = 12'h020;
  localparam logic [ADDR_W-1:0] REG_MISS_CFG    = 12'h024;
  localparam logic [ADDR_W-1:0] REG_TOKEN_CFG0  = 12'h028;
  localparam logic [ADDR_W-1:0] REG_TOKEN_CFG1  = 12'h02C;
  localparam logic [ADDR_W-1:0] REG_EVT_DROPS   = 12'h030;

  // ===========================================================================
  // Command staging
  // ===========================================================================

  localparam logic [ADDR_W-1:0] REG_CMD_CTRL    = 12'h040;
  localparam logic [ADDR_W-1:0] REG_CMD_RULE    = 12'h044;
  localparam logic [ADDR_W-1:0] REG_CMD_PRIO    = 12'h048;
  localparam logic [ADDR_W-1:0] REG_CMD_SLOT    = 12'h04C;
  localparam logic [ADDR_W-1:0] REG_CMD_PROF    = 12'h050;
  localparam logic [ADDR_W-1:0] REG_CMD_SEED    = 12'h054;
  localparam logic [ADDR_W-1:0] REG_DOORBELL    = 12'h058;
  localparam logic [ADDR_W-1:0] REG_CMD_ACT0    = 12'h0A0;
  localparam logic [ADDR_W-1:0] REG_CMD_KEY0    = 12'h200;
  localparam logic [ADDR_W-1:0] REG_CMD_MASK0   = 12'h240;

  localparam int unsigned KEY_WORDS = 16;
  localparam int unsigned ACT_WORDS = 8;

  // ===========================================================================
  // Completion and event queues
  // ===========================================================================

  localparam logic [ADDR_W-1:0] REG_CPL_HEAD    = 12'h0C0;
  localparam logic [ADDR_W-1:0] REG_CPL_DATA0_L = 12'h0C4;
  localparam logic [ADDR_W-1:0] REG_CPL_DATA0_H = 12'h0C8;
  localparam logic [ADDR_W-1:0] REG_CPL_DATA1_L = 12'h0CC;
  localparam logic [ADDR_W-1:0] REG_CPL_DATA1_H = 12'h0D0;
  localparam logic [ADDR_W-1:0] REG_CPL_POP     = 12'h0D4;

  localparam logic [ADDR_W-1:0] REG_EVT_HEAD    = 12'h0E0;
  localparam logic [ADDR_W-1:0] REG_EVT_RULE    = 12'h0E4;
  localparam logic [ADDR_W-1:0] REG_EVT_INFO    = 12'h0E8;
  localparam logic [ADDR_W-1:0] REG_EVT_POP     = 12'h0EC;

  // ===========================================================================
  // Parse graph, nic only
  // ===========================================================================

  localparam logic [ADDR_W-1:0] REG_GRAPH_CTRL   = 12'h280;
  localparam logic [ADDR_W-1:0] REG_GRAPH_STATUS = 12'h284;
  localparam logic [ADDR_W-1:0] REG_TPID0        = 12'h290;
  localparam logic [ADDR_W-1:0] REG_STATE0_A     = 12'h400;
  localparam logic [ADDR_W-1:0] REG_TRANS0_VALUE = 12'h800;

  localparam int unsigned TPID_REGS     = 4;
  localparam int unsigned STATE_STRIDE  = 8;
  localparam int unsigned TRANS_STRIDE  = 16;

  // word offsets inside a state and a transition
  localparam logic [ADDR_W-1:0] STATE_A      = 12'h000;
  localparam logic [ADDR_W-1:0] STATE_B      = 12'h004;
  localparam logic [ADDR_W-1:0] TRANS_VALUE  = 12'h000;
  localparam logic [ADDR_W-1:0] TRANS_MASK   = 12'h004;
  localparam logic [ADDR_W-1:0] TRANS_STATE  = 12'h008;
  localparam logic [ADDR_W-1:0] TRANS_ACTION = 12'h00C;

  // ===========================================================================
  // Per-source counters, 32-bit, wrapping, read-only
  // ===========================================================================

  localparam logic [ADDR_W-1:0] REG_CNT_BASE    = 12'h100;
  localparam logic [ADDR_W-1:0] REG_CNT_STRIDE  = 12'h040;

  localparam logic [ADDR_W-1:0] CNT_FRAMES_IN      = 12'h000;
  localparam logic [ADDR_W-1:0] CNT_BYTES_IN       = 12'h004;
  localparam logic [ADDR_W-1:0] CNT_HITS           = 12'h008;
  localparam logic [ADDR_W-1:0] CNT_MISSES         = 12'h00C;
  localparam logic [ADDR_W-1:0] CNT_DROP_RUNT      = 12'h010;
  localparam logic [ADDR_W-1:0] CNT_DROP_MAC_ERR   = 12'h014;
  localparam logic [ADDR_W-1:0] CNT_DROP_OVERSIZE  = 12'h018;
  localparam logic [ADDR_W-1:0] CNT_DROP_NOT_READY = 12'h01C;
  localparam logic [ADDR_W-1:0] CNT_DROP_LATE      = 12'h020;
  localparam logic [ADDR_W-1:0] CNT_DROP_OUT_FULL  = 12'h024;
  localparam logic [ADDR_W-1:0] CNT_DROP_ACTION    = 12'h028;
  localparam logic [ADDR_W-1:0] CNT_DROP_TTL       = 12'h02C;
  localparam logic [ADDR_W-1:0] CNT_DROP_MISS      = 12'h030;
  localparam logic [ADDR_W-1:0] CNT_EXC_SENT       = 12'h034;
  localparam logic [ADDR_W-1:0] CNT_EXC_REFUSED    = 12'h038;
  localparam logic [ADDR_W-1:0] CNT_EDIT_HOST      = 12'h03C;

  // ===========================================================================
  // Field positions
  // ===========================================================================

  // STATUS
  localparam int unsigned STATUS_READY      = 0;
  localparam int unsigned STATUS_CMD_FULL   = 1;
  localparam int unsigned STATUS_CMD_BUSY   = 2;
  localparam int unsigned STATUS_CPL_LEVEL  = 8;
  localparam int unsigned STATUS_EVT_LEVEL  = 16;

  // IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IRQ_CPL   = 0;
  localparam int unsigned IRQ_EVT   = 1;
  localparam int unsigned IRQ_ERROR = 2;
  localparam int unsigned IRQ_GRAPH = 3;

  // GRAPH_CTRL and GRAPH_STATUS
  localparam int unsigned GRAPH_COMMIT  = 0;
  localparam int unsigned GRAPH_PENDING = 0;
  localparam int unsigned GRAPH_DONE    = 1;
  localparam int unsigned GRAPH_COPY    = 4;

  // TPIDn
  localparam int unsigned TPID_VALUE  = 0;
  localparam int unsigned TPID_ENABLE = 16;

  // STATEn_A and STATEn_B
  localparam int unsigned STATE_KIND        = 0;
  localparam int unsigned STATE_LOOK_A      = 8;
  localparam int unsigned STATE_LOOK_B      = 16;
  localparam int unsigned STATE_LENGTH_AT   = 24;
  localparam int unsigned STATE_LENGTH_BY_8 = 28;
  localparam int unsigned STATE_LENGTH_MASK = 0;
  localparam int unsigned STATE_LENGTH_BASE = 8;

  // TRANSn_STATE and TRANSn_ACTION
  localparam int unsigned TRANS_STATE_VALUE = 0;
  localparam int unsigned TRANS_STATE_MASK  = 8;
  localparam int unsigned TRANS_VALID       = 31;
  localparam int unsigned TRANS_NEXT_STATE  = 0;
  localparam int unsigned TRANS_LAST        = 8;
  localparam int unsigned TRANS_MALFORMED   = 9;
  localparam int unsigned TRANS_USER        = 12;

  // ERROR, write one to clear
  localparam int unsigned ERR_DOORBELL_FULL = 0;
  localparam int unsigned ERR_EVT_OVERFLOW  = 1;

endpackage
