// ============================================================================
// bxb_pkg.sv : configuration, data formats and unit interfaces
// ============================================================================

// Every build uses a different subset of these constants
/* verilator lint_off UNUSEDPARAM */
package bxb_pkg;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef struct packed {
    int unsigned lanes;        // CNPs, VNUs and banks per bank group
    int unsigned ports;        // maximum row weight dc
    int unsigned nm_max;       // maximum entries per message
    int unsigned n_max;        // symbols per code
    int unsigned edge_max;     // edges per code
    int unsigned mb_max;       // base-matrix rows
    int unsigned nb_max;       // base-matrix columns
    int unsigned iter_max;     // iterations per job
    int unsigned codes;        // codes in the code table
    int unsigned ecn_bubbles;  // frontier slots per elementary step
    int unsigned jobs_max;     // jobs in flight
  } cfg_t;

  // Formatter off to keep the columns of this table
  // verilog_format: off
  localparam cfg_t CFG_DEFAULT = '{
    lanes:       16,
    ports:       8,
    nm_max:      32,
    n_max:       576,
    edge_max:    1152,
    mb_max:      12,
    nb_max:      36,
    iter_max:    32,
    codes:       16,
    ecn_bubbles: 9,
    jobs_max:    4
  };

  // Four lanes for layout trials and fast tests, every job decodes the same
  localparam cfg_t CFG_REDUCED = '{
    lanes:       4,
    ports:       8,
    nm_max:      32,
    n_max:       576,
    edge_max:    1152,
    mb_max:      12,
    nb_max:      36,
    iter_max:    32,
    codes:       16,
    ecn_bubbles: 9,
    jobs_max:    4
  };

  // Four lanes and nm up to 16, for unit layouts within the layout size limit
  localparam cfg_t CFG_LAYOUT = '{
    lanes:       4,
    ports:       8,
    nm_max:      16,
    n_max:       576,
    edge_max:    1152,
    mb_max:      12,
    nb_max:      36,
    iter_max:    32,
    codes:       16,
    ecn_bubbles: 9,
    jobs_max:    4
  };
  // verilog_format: on

  // ==========================================================================
  // Fixed formats
  // ==========================================================================

  // Formatter off to keep the columns of this table
  // verilog_format: off
  localparam int unsigned SYM_W        = 8;   // symbol, polynomial basis
  localparam int unsigned LDR_W        = 5;   // log-density ratio
  localparam int unsigned LDR_MAX      = 31;
  localparam int unsigned ENTRY_W      = SYM_W + LDR_W;
  localparam int unsigned BEAT_ENTRIES = 16;  // entries per beat and word
  localparam int unsigned BEAT_W       = BEAT_ENTRIES * ENTRY_W;
  localparam int unsigned COUNT_W      = 6;   // valid entries 0..32
  localparam int unsigned BITS_MAX     = 8;   // log2 q of GF(256)
  localparam int unsigned LLR_W        = 6;   // channel LLR
  localparam int unsigned SOFT_W       = 8;   // HARQ soft value
  localparam int unsigned SOFT_MAX     = 127;
  localparam int unsigned LCH_W        = 9;   // exact channel metric sum
  localparam int unsigned OFFSET_W     = 4;   // offset(q, nm)
  localparam int unsigned ITER_W       = 6;   // 1..32
  localparam int unsigned NM_W         = 6;   // 4..32
  localparam int unsigned DC_W         = 4;   // 4..8
  localparam int unsigned PORT_W       = 3;
  localparam int unsigned CODE_W       = 4;
  localparam int unsigned SHIFT_W      = 6;   // 0..Z-1
  localparam int unsigned ROW_W        = 4;   // block row 0..11
  localparam int unsigned COL_W        = 6;   // block column 0..35
  localparam int unsigned SYMIDX_W     = 10;  // symbol index 0..575
  localparam int unsigned SEQ_W        = 8;   // dispatch sequence number

  localparam int unsigned AXI_DATA_W   = 128;
  localparam int unsigned AXI_ADDR_W   = 64;
  localparam int unsigned AXI_ID_W     = 4;
  localparam int unsigned AXIL_DATA_W  = 32;
  localparam int unsigned AXIL_ADDR_W  = 32;
  localparam int unsigned DMA_BEATS_W  = 12;  // beats per client transfer

  localparam int unsigned VNU_LATENCY  = 10;  // vnu_in to vnu_out, cycles
  localparam int unsigned CNP_CHECKS   = 12;  // check table entries per CNP
  localparam int unsigned CNP_ENTRIES  = 192; // input ring entries, a multiple of 32
  localparam int unsigned CNP_BASE_W   = 9;   // block base counter
  localparam int unsigned CNP_ADDR_W   = 8;   // ring entry address

  typedef logic [SYM_W-1:0]    sym_t;
  typedef logic [LDR_W-1:0]    ldr_t;
  typedef logic [COUNT_W-1:0]  count_t;
  typedef logic [LCH_W-1:0]    lch_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  // verilog_format: on

  // Field select, primitive polynomials x^4+x+1, x^6+x+1, x^8+x^4+x^3+x^2+1
  typedef enum logic [1:0] {
    GF16  = 2'd0,
    GF64  = 2'd1,
    GF256 = 2'd2
  } field_e;

  // Circulant size select
  typedef enum logic [1:0] {
    Z16 = 2'd0,
    Z32 = 2'd1,
    Z48 = 2'd2,
    Z64 = 2'd3
  } zsel_e;

  // One (symbol, LDR) pair; entry 0 of a beat sits in bits [12:0]
  typedef struct packed {
    sym_t sym;
    ldr_t ldr;
  } entry_t;

  typedef entry_t [BEAT_ENTRIES-1:0] beat_t;

  // Channel record of one symbol (hard decision, bit magnitudes, forced)
  typedef struct packed {
    logic                           forced;
    sym_t                           hard;
    logic [BITS_MAX-1:0][LDR_W-1:0] mag;
  } chan_t;

  localparam int unsigned CHAN_W = $bits(chan_t);

  // Count and gamma of an extrinsic list, kept in the low channel bits
  typedef struct packed {
    count_t count;
    ldr_t   gamma;
  } soft_rec_t;

  // Run-time mode shared by every lane of a job. minmax selects min-max check
  // nodes, and offset then holds offset_mm(q, nm).
  typedef struct packed {
    field_e field;
    logic [NM_W-1:0] nm;
    offset_t offset;
    logic minmax;
  } mode_t;

  // ==========================================================================
  // Code description read by the scheduler
  // ==========================================================================

  // One nonzero block of a base-matrix row, seen from a CNP port
  typedef struct packed {
    logic [COL_W-1:0]    col;        // block column j
    logic [SHIFT_W-1:0]  shift;      // circulant shift s
    sym_t                h;          // GF coefficient
    logic [1:0]          dv;         // column weight 2 or 3
    logic [1:0]          slot;       // this row's slot within the column
    logic [SYMIDX_W-1:0] edge_base;  // lane-local edge base E_j
    logic [SYMIDX_W-1:0] node_base;  // lane-local node base A_j
  } port_info_t;

  typedef struct packed {
    logic [DC_W-1:0]                    dc;
    port_info_t [CFG_DEFAULT.ports-1:0] port;
  } row_info_t;

  typedef struct packed {
    logic           valid;
    logic           encodable;
    field_e         field;
    zsel_e          zsel;
    logic [ROW_W:0] mb;         // 1..12
    logic [COL_W:0] nb;         // 1..36
  } code_info_t;

  // Scheduler read of one row of a code slot
  typedef struct packed {
    logic [CODE_W-1:0] code;
    logic              slot;
    logic [ROW_W-1:0]  row;
  } ct_req_t;

  typedef struct packed {
    code_info_t code;
    row_info_t  row;
  } ct_rsp_t;

  // ==========================================================================
  // Jobs and results
  // ==========================================================================

  typedef enum logic [3:0] {
    ST_OK            = 4'd0,
    ST_DECODE_FAIL   = 4'd1,
    ST_CRC_FAIL      = 4'd2,
    ST_INVALID       = 4'd3,
    ST_BAD_CODE      = 4'd4,
    ST_DESC_ERR      = 4'd5,
    ST_BUS_ERR       = 4'd6,
    ST_ABORTED       = 4'd7,
    ST_NOT_ENCODABLE = 4'd8
  } status_e;

  typedef struct packed {
    logic early_stop;
    logic crc_check;
    logic harq_in;
    logic harq_out;
    logic sym_out;
  } job_flags_t;

  // Validated decode job as handed from bxb_regs to the engines
  typedef struct packed {
    logic [SEQ_W-1:0]      seq;
    logic [CODE_W-1:0]     code;
    logic                  slot;
    code_info_t            info;
    logic [NM_W-1:0]       nm;
    offset_t               offset;         // offset or offset_mm of the job's mode
    logic                  minmax;         // min-max check nodes
    logic [ITER_W-1:0]     iters;
    job_flags_t            flags;
    logic [AXI_ADDR_W-1:0] llr_addr;
    logic [AXI_ADDR_W-1:0] soft_in_addr;
    logic [AXI_ADDR_W-1:0] soft_out_addr;
    logic [AXI_ADDR_W-1:0] dec_addr;
    logic [SYMIDX_W-1:0]   punct_start;
    logic [SYMIDX_W-1:0]   punct_len;
    logic [SYMIDX_W-1:0]   short_start;
    logic [SYMIDX_W-1:0]   short_len;
    logic [NM_W-1:0]       sym_k;          // entries per symbol record
    logic [AXI_ADDR_W-1:0] sym_addr;
  } job_t;

  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    status_e           status;
    logic [ITER_W-1:0] iters;
    logic              crc_ok;
    logic              soft_written;
  } result_t;

  // ==========================================================================
  // Encoder
  // ==========================================================================

  // Formatter off to keep the columns of this table
  // verilog_format: off
  localparam int unsigned ENC_SETS       = 3;   // codewords held by bxb_enc
  localparam int unsigned ENC_LEN_W      = 7;   // coset length L, 1..64
  localparam int unsigned ENC_CT_PENDING = 2;   // code-table reads outstanding
  localparam int unsigned ENC_LANES      = AXI_DATA_W / SYM_W;
  // verilog_format: on

  // First-parity solve constants of a code slot, derived at commit
  typedef struct packed {
    sym_t                 c;      // a / b, 0 for a one-term circulant
    sym_t                 kappa;  // 1 / (1 + c^L)
    sym_t                 beta;   // 1 / b
    logic [SHIFT_W-1:0]   tau;    // shift of term b
    logic [SHIFT_W-1:0]   delta;  // shift of a minus shift of b, or 0
    logic [ENC_LEN_W-1:0] len;    // coset length L
  } enc_solve_t;

  // Encoder read of one row of a code slot
  typedef struct packed {
    logic [CODE_W-1:0] code;
    logic              slot;
    logic [ROW_W-1:0]  row;
  } enc_ct_req_t;

  typedef struct packed {
    code_info_t code;
    row_info_t  row;
    enc_solve_t parity;  // first-parity solve constants
  } enc_ct_rsp_t;

  // Validated encode job as handed from bxb_regs to bxb_enc
  typedef struct packed {
    logic [SEQ_W-1:0]      seq;
    logic [CODE_W-1:0]     code;
    logic                  slot;
    code_info_t            info;
    logic [AXI_ADDR_W-1:0] info_addr;
    logic [AXI_ADDR_W-1:0] cw_addr;
  } enc_job_t;

  // ST_OK, ST_BUS_ERR or ST_ABORTED
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    status_e          status;
  } enc_result_t;

  // ==========================================================================
  // DMA client interface (16-byte aligned, whole beats)
  // ==========================================================================

  // Burst geometry
  // verilog_format: off
  localparam int unsigned DMA_BURST_BEATS = 16;                       // beats per burst, at most
  localparam int unsigned DMA_LEN_W       = $clog2(DMA_BURST_BEATS);  // AxLEN bits in use
  localparam int unsigned DMA_BEAT_BYTES  = AXI_DATA_W / 8;
  localparam int unsigned DMA_PAGE_BYTES  = 4096;                     // no burst crosses it
  // verilog_format: on

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  addr;
    logic [DMA_BEATS_W-1:0] beats;  // 1..4095
  } dma_cmd_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
    logic                  err;   // SLVERR or DECERR on this beat
  } dma_rdata_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } dma_wdata_t;

  // One per write command, after every burst of it has its B response
  typedef struct packed {logic err;} dma_wrsp_t;

  // ==========================================================================
  // Decoder datapath, per lane
  // ==========================================================================

  // Read path to VNU, one beat per cycle
  typedef struct packed {
    logic       first;      // first beat of the message
    logic       last;       // last beat of the message
    logic [1:0] dv;
    logic       absent1;
    logic       absent2;
    count_t     count1;
    count_t     count2;
    beat_t      v1;         // other slot, earlier block row
    beat_t      v2;         // other slot, later block row
    beat_t      intr;       // intrinsic list beat
    chan_t      chan;
    logic       soft_pass;  // merge V1 with V2 only, no intrinsic
  } vnu_req_t;

  // Message beat between VNU, permutation, CNP and write path
  typedef struct packed {
    logic   first;
    logic   last;
    count_t count;    // valid entries of the message
    beat_t  entries;
  } msg_beat_t;

  // CNP output beat of one port, decision carried on every beat
  typedef struct packed {
    logic   first;
    logic   last;
    count_t count;
    beat_t  entries;
    sym_t   decision;
  } cnp_beat_t;

  // CNP block of a message: nm rounded up to a power of two
  function automatic logic [COUNT_W-1:0] cnp_block(input logic [NM_W-1:0] nm);
    if (nm <= NM_W'(4)) begin
      return COUNT_W'(4);
    end else if (nm <= NM_W'(8)) begin
      return COUNT_W'(8);
    end else if (nm <= NM_W'(16)) begin
      return COUNT_W'(16);
    end
    return COUNT_W'(32);
  endfunction

  // Check control shared by all lanes of a group
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [DC_W-1:0]   dc;
    mode_t             mode;
  } check_ctl_t;

  // Load path to msgmem, one intrinsic beat per cycle and lane
  typedef struct packed {
    logic [SYMIDX_W-1:0] node;     // lane-local node index
    logic                beat;
    logic                last;
    beat_t               entries;
    chan_t               chan;     // record of the node, on every beat
  } load_beat_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic int unsigned field_bits(field_e field);
    case (field)
      GF16:    return 4;
      GF64:    return 6;
      default: return 8;
    endcase
  endfunction

  function automatic int unsigned zsel_size(zsel_e zsel);
    return 16 * (int'(zsel) + 1);
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
