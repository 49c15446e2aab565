// ============================================================================
// bxb_host_pkg.sv : register map, descriptor and completion formats
// ============================================================================

// Every unit imports the whole map but reads only its own part
/* verilator lint_off UNUSEDPARAM */
package bxb_host_pkg;

  import bxb_pkg::*;

  // ==========================================================================
  // Register offsets
  // ==========================================================================

  localparam int unsigned REG_ADDR_W = 12;

  typedef logic [REG_ADDR_W-1:0] reg_addr_t;

  localparam reg_addr_t REG_ID = 12'h000;
  localparam reg_addr_t REG_VERSION = 12'h004;
  localparam reg_addr_t REG_CTRL = 12'h008;
  localparam reg_addr_t REG_STATUS = 12'h00C;
  localparam reg_addr_t REG_R0_BASE_LO = 12'h020;
  localparam reg_addr_t REG_R0_BASE_HI = 12'h024;
  localparam reg_addr_t REG_R0_SIZE = 12'h028;
  localparam reg_addr_t REG_R0_PROD = 12'h02C;
  localparam reg_addr_t REG_R0_CONS = 12'h030;
  localparam reg_addr_t REG_R1_BASE_LO = 12'h040;
  localparam reg_addr_t REG_R1_BASE_HI = 12'h044;
  localparam reg_addr_t REG_R1_SIZE = 12'h048;
  localparam reg_addr_t REG_R1_PROD = 12'h04C;
  localparam reg_addr_t REG_R1_CONS = 12'h050;
  localparam reg_addr_t REG_CQ_BASE_LO = 12'h060;
  localparam reg_addr_t REG_CQ_BASE_HI = 12'h064;
  localparam reg_addr_t REG_CQ_SIZE = 12'h068;
  localparam reg_addr_t REG_CQ_PROD = 12'h06C;
  localparam reg_addr_t REG_CQ_CONS = 12'h070;
  localparam reg_addr_t REG_IRQ_STATUS = 12'h080;
  localparam reg_addr_t REG_IRQ_ENABLE = 12'h084;
  localparam reg_addr_t REG_IRQ_COUNT = 12'h088;
  localparam reg_addr_t REG_IRQ_TIMER = 12'h08C;
  localparam reg_addr_t REG_ABORT = 12'h090;
  localparam reg_addr_t REG_CT_SEL = 12'h0A0;
  localparam reg_addr_t REG_CT_DATA = 12'h0A4;
  localparam reg_addr_t REG_CT_COMMIT = 12'h0A8;
  localparam reg_addr_t REG_CT_ACTIVE = 12'h0AC;
  localparam reg_addr_t REG_CT_VALID = 12'h0B0;
  localparam reg_addr_t REG_CT_ENCODABLE = 12'h0B4;
  localparam reg_addr_t REG_CT_BUSY = 12'h0B8;
  localparam reg_addr_t REG_CNT_DONE = 12'h0C0;
  localparam reg_addr_t REG_CNT_DEC_FAIL = 12'h0C4;
  localparam reg_addr_t REG_CNT_CRC_FAIL = 12'h0C8;
  localparam reg_addr_t REG_CNT_BUS_ERR = 12'h0CC;
  localparam reg_addr_t REG_CNT_ABORTED = 12'h0D0;
  localparam reg_addr_t REG_CNT_INVALID = 12'h0D4;
  localparam reg_addr_t REG_OFFSET = 12'h100;
  localparam reg_addr_t REG_OFFSET_MM = 12'h180;

  // Offset tables, one bank per check-node mode (the MIN_MAX flag is the
  // bank index) and one block of words per field
  localparam int unsigned OFFSET_BANKS = 2;
  localparam int unsigned OFFSET_BANK_MM = 1;
  localparam int unsigned OFFSET_FIELDS = 3;
  localparam int unsigned OFFSET_WORDS = 5;
  localparam int unsigned OFFSET_FIELD_STEP = 32'h20;
  localparam int unsigned OFFSET_NM_MIN = 4;
  localparam int unsigned OFFSET_NM_MAX = 32;

  localparam logic [31:0] ID_VALUE = 32'h4E42_4C44;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0002;

  // Register fields
  localparam int unsigned CTRL_RING0_EN = 0;
  localparam int unsigned CTRL_RING1_EN = 1;
  localparam int unsigned CTRL_CNT_CLEAR = 8;
  localparam int unsigned STATUS_GLOBAL_ERR = 0;
  localparam int unsigned STATUS_IDLE = 1;
  localparam int unsigned STATUS_CQ_FULL = 2;
  localparam int unsigned STATUS_IN_FLIGHT = 4;
  localparam int unsigned IRQ_CPL = 0;
  localparam int unsigned IRQ_ERR = 1;
  localparam int unsigned ABORT_RING = 8;
  localparam int unsigned CT_SEL_WORD = 8;

  localparam int unsigned RINGS = 2;
  localparam int unsigned RING_IDX_W = 8;
  localparam int unsigned RING_LOG2_MAX = 8;
  localparam int unsigned IRQ_COUNT_W = 8;
  localparam int unsigned IRQ_TIMER_W = 24;
  localparam int unsigned COUNTER_W = 32;

  typedef logic [RING_IDX_W-1:0] ring_idx_t;
  typedef logic [3:0] ring_log2_t;

  function automatic ring_idx_t ring_mask(input ring_log2_t log2);
    return ring_idx_t'((9'd1 << log2) - 9'd1);
  endfunction

  // ==========================================================================
  // Code window
  // ==========================================================================

  localparam int unsigned CT_WORD_W = 24;
  localparam int unsigned CT_WORD_IDX_W = 7;
  localparam int unsigned CT_BLOCKS_MAX = 96;
  localparam int unsigned CT_BLOCK_IDX_W = 7;

  typedef struct packed {
    logic [0:0]                unused;
    logic [CT_BLOCK_IDX_W-1:0] blocks;
    logic [1:0]                spare;
    logic [COL_W-1:0]          nb;
    logic [ROW_W-1:0]          mb;
    zsel_e                     zsel;
    field_e                    field;
  } ct_header_t;

  typedef struct packed {
    sym_t               h;
    logic [SHIFT_W-1:0] shift;
    logic [COL_W-1:0]   col;
    logic [ROW_W-1:0]   row;
  } ct_block_t;

  // ==========================================================================
  // Submission descriptor, byte 0 in bits [7:0]
  // ==========================================================================

  localparam logic [7:0] DESC_TYPE_DECODE = 8'd0;
  localparam logic [7:0] DESC_TYPE_ENCODE = 8'd1;

  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned DESC_BEATS = DESC_BYTES / (AXI_DATA_W / 8);

  // Entries per symbol record with SYM_OUT
  localparam int unsigned DESC_SYM_K_MIN = 1;
  localparam int unsigned DESC_SYM_K_MAX = 32;

  typedef struct packed {
    logic [63:0] sym_addr;
    logic [15:0] short_len;
    logic [15:0] short_start;
    logic [15:0] punct_len;
    logic [15:0] punct_start;
    logic [63:0] dec_addr;
    logic [63:0] soft_out_addr;
    logic [63:0] soft_in_addr;
    logic [63:0] llr_addr;
    logic [31:0] llr_len;
    logic [31:0] tag;
    logic [15:0] reserved_06;
    logic [7:0]  sym_k;
    logic [1:0]  flags_spare;
    logic        sym_out;
    logic        min_max;
    logic        harq_out;
    logic        harq_in;
    logic        crc_en;
    logic        early_stop;
    logic [7:0]  iter_max;
    logic [7:0]  nm;
    logic [7:0]  code;
    logic [7:0]  job_type;
  } desc_t;

  // Encode descriptor, same bytes as desc_t, unused fields ignored
  typedef struct packed {
    logic [63:0] reserved_38;
    logic [63:0] reserved_30;
    logic [63:0] cw_addr;
    logic [63:0] reserved_20;
    logic [63:0] reserved_18;
    logic [63:0] info_addr;
    logic [31:0] info_len;
    logic [31:0] tag;
    logic [23:0] reserved_05;
    logic [7:0]  reserved_04;
    logic [7:0]  reserved_03;
    logic [7:0]  reserved_02;
    logic [7:0]  code;
    logic [7:0]  job_type;
  } enc_desc_t;

  // ==========================================================================
  // Completion record, byte 0 in bits [7:0]
  // ==========================================================================

  localparam int unsigned CPL_BYTES = 16;

  typedef struct packed {
    logic        phase;
    logic [30:0] reserved_0c;
    logic [15:0] seq;
    logic [15:0] slot;
    logic [7:0]  ring;
    logic [4:0]  flags_spare;
    logic        soft_out_full;
    logic        crc_ok;
    logic        crc_checked;
    logic [7:0]  iterations;
    logic [7:0]  status;
    logic [31:0] tag;
  } cpl_t;

  // ==========================================================================
  // Code lookup at descriptor validation
  // ==========================================================================

  typedef struct packed {
    logic                valid;
    logic                slot;
    code_info_t          info;
    logic [SYMIDX_W-1:0] n_sym;
    logic [SYMIDX_W-1:0] k_sym;
  } ct_lookup_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
