// ============================================================================
// bxb_regs.sv : AXI4-Lite registers, rings, interrupts and code table
// ============================================================================

module bxb_regs
  import bxb_pkg::*;
  import bxb_host_pkg::*;
#(
    parameter cfg_t        CFG          = CFG_DEFAULT,
    parameter int unsigned RESULT_PORTS = 2,
    parameter type         job_t        = bxb_pkg::job_t,
    parameter type         result_t     = bxb_pkg::result_t,
    parameter type         dma_cmd_t    = bxb_pkg::dma_cmd_t,
    parameter type         dma_rdata_t  = bxb_pkg::dma_rdata_t,
    parameter type         dma_wdata_t  = bxb_pkg::dma_wdata_t,
    parameter type         dma_wrsp_t   = bxb_pkg::dma_wrsp_t,
    parameter type         ct_req_t     = bxb_pkg::ct_req_t,
    parameter type         ct_rsp_t     = bxb_pkg::ct_rsp_t,
    parameter type         enc_job_t    = bxb_pkg::enc_job_t,
    parameter type         enc_result_t = bxb_pkg::enc_result_t,
    parameter type         enc_req_t    = bxb_pkg::enc_ct_req_t,
    parameter type         enc_rsp_t    = bxb_pkg::enc_ct_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave, decoded on bits [11:2] with protection ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic                   irq,

    // Descriptor reads
    output logic       desc_cmd_valid,
    input  logic       desc_cmd_ready,
    output dma_cmd_t   desc_cmd,
    input  logic       desc_data_valid,
    output logic       desc_data_ready,
    input  dma_rdata_t desc_data,

    // Completion record writes
    output logic       cpl_cmd_valid,
    input  logic       cpl_cmd_ready,
    output dma_cmd_t   cpl_cmd,
    output logic       cpl_data_valid,
    input  logic       cpl_data_ready,
    output dma_wdata_t cpl_data,
    input  logic       cpl_rsp_valid,
    output logic       cpl_rsp_ready,
    input  dma_wrsp_t  cpl_rsp,

    // Engines
    output logic                       job_valid,
    input  logic                       job_ready,
    output job_t                       job,
    input  logic    [RESULT_PORTS-1:0] result_valid,
    input  result_t                    result      [RESULT_PORTS],
    output logic                       abort_valid,
    output logic    [       SEQ_W-1:0] abort_seq,

    // Scheduler code reads
    input  logic    ct_req_valid,
    input  ct_req_t ct_req,
    output logic    ct_rsp_valid,
    output ct_rsp_t ct_rsp,

    // Encoder jobs, results and code reads
    output logic        enc_job_valid,
    input  logic        enc_job_ready,
    output enc_job_t    enc_job,
    output logic        enc_job_aborted,
    input  logic        enc_result_valid,
    output logic        enc_result_ready,
    input  enc_result_t enc_result,
    input  logic        enc_ct_req_valid,
    output logic        enc_ct_req_ready,
    input  enc_req_t    enc_ct_req,
    output logic        enc_ct_rsp_valid,
    output enc_rsp_t    enc_ct_rsp
);

  // Offset indexes of the read decode, 2 and 6 bits
  localparam int unsigned OFFSET_FIELD_SPAN = 4;
  localparam int unsigned OFFSET_NM_SPAN = 64;

  // ==========================================================================
  // Register state
  // ==========================================================================
  logic       [        RINGS-1:0] ring_enable;
  logic       [             63:0] ring_base       [       RINGS];
  ring_log2_t                     ring_log2       [       RINGS];
  ring_idx_t                      ring_prod       [       RINGS];
  logic       [        RINGS-1:0] ring_clear;
  logic       [             63:0] cq_base;
  ring_log2_t                     cq_log2;
  ring_idx_t                      cq_cons;
  logic                           cq_clear;
  logic       [              1:0] irq_status;
  logic       [              1:0] irq_enable;
  logic       [  IRQ_COUNT_W-1:0] irq_count;
  logic       [  IRQ_TIMER_W-1:0] irq_timer;
  logic       [       CODE_W-1:0] ct_sel_code;
  logic       [CT_WORD_IDX_W-1:0] ct_sel_word;
  logic       [    COUNTER_W-1:0] cnt_done;
  logic       [    COUNTER_W-1:0] cnt_dec_fail;
  logic       [    COUNTER_W-1:0] cnt_crc_fail;
  logic       [    COUNTER_W-1:0] cnt_bus_err;
  logic       [    COUNTER_W-1:0] cnt_aborted;
  logic       [    COUNTER_W-1:0] cnt_invalid;
  offset_t                        offset_table    [OFFSET_BANKS] [OFFSET_FIELDS][OFFSET_NM_MAX+1];
  logic                           abort_req_valid;
  logic                           abort_req_ring;
  ring_idx_t                      abort_req_slot;

  // From the job and code units
  ring_idx_t                      ring_cons       [       RINGS];
  logic       [        RINGS-1:0] ring_active;
  logic       [              2:0] in_flight;
  logic                           idle;
  ring_idx_t                      cq_prod;
  logic                           cq_full;
  logic                           global_err;
  logic                           cpl_event;
  status_e                        cpl_status;
  logic                           cpl_error_event;
  logic       [             15:0] code_active;
  logic       [             15:0] code_valid;
  logic       [             15:0] code_encodable;
  logic       [             15:0] code_busy;
  logic       [    CT_WORD_W-1:0] win_rd_data;

  // ==========================================================================
  // AXI4-Lite channels
  // ==========================================================================
  reg_addr_t                      aw_addr;
  logic       [  AXIL_DATA_W-1:0] w_data;
  logic       [              3:0] w_strb;
  reg_addr_t                      ar_addr;
  reg_addr_t                      ar_addr_next;
  logic                           wr_go;
  logic                           rd_go;
  logic                           rd_go_next;
  logic                           wr_ok;
  logic       [  AXIL_DATA_W-1:0] rd_value;
  logic                           rd_ok;
  logic                           rd_window;

  bxb_regs_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .wr_go         (wr_go),
      .aw_addr       (aw_addr),
      .w_data        (w_data),
      .w_strb        (w_strb),
      .wr_ok         (wr_ok),
      .rd_go         (rd_go),
      .ar_addr       (ar_addr),
      .rd_go_next    (rd_go_next),
      .ar_addr_next  (ar_addr_next),
      .rd_value      (rd_value),
      .rd_ok         (rd_ok),
      .rd_window     (rd_window),
      .win_rd_data   (win_rd_data)
  );

  // ==========================================================================
  // Write decode
  // ==========================================================================
  logic        wr_ring_cfg_ok[RINGS];
  logic        wr_cq_cfg_ok;
  logic        wr_window_ok;
  logic        ct_code_ok;
  logic        ct_word_ok;
  logic        off_bank_w;
  logic [ 1:0] off_field_w;
  logic [ 2:0] off_word_w;
  logic        off_hit_w;
  logic [15:0] commit_codes;

  assign ct_code_ok = (32'(ct_sel_code) < CFG.codes);
  assign ct_word_ok = (32'(ct_sel_word) <= CT_BLOCKS_MAX);
  assign off_bank_w = (aw_addr[REG_ADDR_W-1:7] == REG_OFFSET_MM[REG_ADDR_W-1:7]);
  assign off_field_w = aw_addr[6:5];
  assign off_word_w = aw_addr[4:2];
  assign off_hit_w   = (off_bank_w || (aw_addr[REG_ADDR_W-1:7] == REG_OFFSET[REG_ADDR_W-1:7]))
                    && (off_field_w != 2'd3) && (32'(off_word_w) < OFFSET_WORDS);
  assign commit_codes = w_data[15:0] & 16'((17'd1 << CFG.codes) - 17'd1);

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring_cfg
    assign wr_ring_cfg_ok[ring] = !ring_enable[ring] && !ring_active[ring];
  end

  assign wr_cq_cfg_ok = (ring_enable == '0) && (in_flight == '0);
  assign wr_window_ok = ct_code_ok && ct_word_ok && !code_busy[ct_sel_code];

  always_comb begin
    wr_ok = 1'b0;
    if (w_strb == 4'hF) begin
      case (aw_addr)
        REG_CTRL, REG_R0_PROD, REG_R1_PROD, REG_CQ_CONS, REG_IRQ_STATUS, REG_IRQ_ENABLE,
        REG_IRQ_COUNT, REG_IRQ_TIMER, REG_ABORT, REG_CT_SEL:
        wr_ok = 1'b1;
        REG_R0_BASE_LO, REG_R0_BASE_HI: wr_ok = wr_ring_cfg_ok[0];
        REG_R1_BASE_LO, REG_R1_BASE_HI: wr_ok = wr_ring_cfg_ok[1];
        REG_R0_SIZE: wr_ok = wr_ring_cfg_ok[0] && (w_data[3:0] <= 4'(RING_LOG2_MAX));
        REG_R1_SIZE: wr_ok = wr_ring_cfg_ok[1] && (w_data[3:0] <= 4'(RING_LOG2_MAX));
        REG_CQ_BASE_LO, REG_CQ_BASE_HI: wr_ok = wr_cq_cfg_ok;
        REG_CQ_SIZE: wr_ok = wr_cq_cfg_ok && (w_data[3:0] <= 4'(RING_LOG2_MAX));
        REG_CT_DATA: wr_ok = wr_window_ok;
        REG_CT_COMMIT: wr_ok = ((commit_codes & code_busy) == '0);
        default: wr_ok = off_hit_w;
      endcase
    end
  end

  // ==========================================================================
  // Read decode
  // ==========================================================================
  logic          off_bank_r;
  logic    [1:0] off_field_r;
  logic    [2:0] off_word_r;
  logic          off_hit_r;

  // Offset table as read back, defined with the tables below
  offset_t       offset_read [OFFSET_BANKS][OFFSET_FIELD_SPAN][OFFSET_NM_SPAN];

  assign off_bank_r = (ar_addr[REG_ADDR_W-1:7] == REG_OFFSET_MM[REG_ADDR_W-1:7]);
  assign off_field_r = ar_addr[6:5];
  assign off_word_r = ar_addr[4:2];
  assign off_hit_r   = (off_bank_r || (ar_addr[REG_ADDR_W-1:7] == REG_OFFSET[REG_ADDR_W-1:7]))
                    && (off_field_r != 2'd3) && (32'(off_word_r) < OFFSET_WORDS);

  always_comb begin
    rd_value  = '0;
    rd_ok     = 1'b1;
    rd_window = 1'b0;
    case (ar_addr)
      REG_ID:           rd_value = ID_VALUE;
      REG_VERSION:      rd_value = VERSION_VALUE;
      REG_CTRL:         rd_value = 32'(ring_enable);
      REG_STATUS: begin
        rd_value[STATUS_GLOBAL_ERR]   = global_err;
        rd_value[STATUS_IDLE]         = idle;
        rd_value[STATUS_CQ_FULL]      = cq_full;
        rd_value[STATUS_IN_FLIGHT+:3] = in_flight;
      end
      REG_R0_BASE_LO:   rd_value = ring_base[0][31:0];
      REG_R0_BASE_HI:   rd_value = ring_base[0][63:32];
      REG_R0_SIZE:      rd_value = 32'(ring_log2[0]);
      REG_R0_PROD:      rd_value = 32'(ring_prod[0]);
      REG_R0_CONS:      rd_value = 32'(ring_cons[0]);
      REG_R1_BASE_LO:   rd_value = ring_base[1][31:0];
      REG_R1_BASE_HI:   rd_value = ring_base[1][63:32];
      REG_R1_SIZE:      rd_value = 32'(ring_log2[1]);
      REG_R1_PROD:      rd_value = 32'(ring_prod[1]);
      REG_R1_CONS:      rd_value = 32'(ring_cons[1]);
      REG_CQ_BASE_LO:   rd_value = cq_base[31:0];
      REG_CQ_BASE_HI:   rd_value = cq_base[63:32];
      REG_CQ_SIZE:      rd_value = 32'(cq_log2);
      REG_CQ_PROD:      rd_value = 32'(cq_prod);
      REG_CQ_CONS:      rd_value = 32'(cq_cons);
      REG_IRQ_STATUS:   rd_value = 32'(irq_status);
      REG_IRQ_ENABLE:   rd_value = 32'(irq_enable);
      REG_IRQ_COUNT:    rd_value = 32'(irq_count);
      REG_IRQ_TIMER:    rd_value = 32'(irq_timer);
      REG_ABORT:        rd_value = '0;
      REG_CT_SEL:       rd_value = {17'd0, ct_sel_word, 4'd0, ct_sel_code};
      REG_CT_DATA: begin
        rd_ok     = ct_code_ok && ct_word_ok;
        rd_window = rd_ok;
      end
      REG_CT_COMMIT:    rd_value = '0;
      REG_CT_ACTIVE:    rd_value = 32'(code_active);
      REG_CT_VALID:     rd_value = 32'(code_valid);
      REG_CT_ENCODABLE: rd_value = 32'(code_encodable);
      REG_CT_BUSY:      rd_value = 32'(code_busy);
      REG_CNT_DONE:     rd_value = cnt_done;
      REG_CNT_DEC_FAIL: rd_value = cnt_dec_fail;
      REG_CNT_CRC_FAIL: rd_value = cnt_crc_fail;
      REG_CNT_BUS_ERR:  rd_value = cnt_bus_err;
      REG_CNT_ABORTED:  rd_value = cnt_aborted;
      REG_CNT_INVALID:  rd_value = cnt_invalid;
      default: begin
        rd_ok = off_hit_r;
        if (off_hit_r) begin
          for (int nibble = 0; nibble < 8; nibble++) begin
            if (((int'(off_word_r) * 8 + nibble) >= OFFSET_NM_MIN)
                && ((int'(off_word_r) * 8 + nibble) <= OFFSET_NM_MAX)) begin
              rd_value[nibble*4+:4] =
                  offset_read[off_bank_r][off_field_r][int'(off_word_r)*8+nibble];
            end
          end
        end
      end
    endcase
  end

  // ==========================================================================
  // Register writes
  // ==========================================================================
  logic wr_do;
  logic win_wr_valid;
  logic win_rd_valid;
  logic commit_valid;
  logic cnt_clear;
  logic irq_cpl_set;

  assign wr_do         = wr_go && wr_ok;
  assign win_wr_valid  = wr_do && (aw_addr == REG_CT_DATA);
  assign win_rd_valid  = rd_go && rd_window;
  assign commit_valid  = wr_do && (aw_addr == REG_CT_COMMIT);
  assign cnt_clear     = wr_do && (aw_addr == REG_CTRL) && w_data[CTRL_CNT_CLEAR];

  // The job units clear their own ring state at the edge that performs a
  // size write, so a read in the first response cycle sees every index at 0
  assign ring_clear[0] = wr_do && (aw_addr == REG_R0_SIZE);
  assign ring_clear[1] = wr_do && (aw_addr == REG_R1_SIZE);
  assign cq_clear      = wr_do && (aw_addr == REG_CQ_SIZE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_enable     <= '0;
      cq_base         <= '0;
      cq_log2         <= '0;
      cq_cons         <= '0;
      irq_enable      <= '0;
      irq_count       <= IRQ_COUNT_W'(1);
      irq_timer       <= '0;
      abort_req_valid <= 1'b0;
      abort_req_ring  <= 1'b0;
      abort_req_slot  <= '0;
      for (int ring = 0; ring < RINGS; ring++) begin
        ring_base[ring] <= '0;
        ring_log2[ring] <= '0;
        ring_prod[ring] <= '0;
      end
    end else begin
      abort_req_valid <= 1'b0;

      if (wr_do) begin
        case (aw_addr)
          REG_CTRL: ring_enable <= w_data[RINGS-1:0];
          REG_R0_BASE_LO: ring_base[0][31:0] <= {w_data[31:6], 6'd0};
          REG_R0_BASE_HI: ring_base[0][63:32] <= w_data;
          REG_R0_SIZE: begin
            ring_log2[0] <= w_data[3:0];
            ring_prod[0] <= '0;
          end
          REG_R0_PROD: ring_prod[0] <= w_data[RING_IDX_W-1:0] & ring_mask(ring_log2[0]);
          REG_R1_BASE_LO: ring_base[1][31:0] <= {w_data[31:6], 6'd0};
          REG_R1_BASE_HI: ring_base[1][63:32] <= w_data;
          REG_R1_SIZE: begin
            ring_log2[1] <= w_data[3:0];
            ring_prod[1] <= '0;
          end
          REG_R1_PROD: ring_prod[1] <= w_data[RING_IDX_W-1:0] & ring_mask(ring_log2[1]);
          REG_CQ_BASE_LO: cq_base[31:0] <= {w_data[31:4], 4'd0};
          REG_CQ_BASE_HI: cq_base[63:32] <= w_data;
          REG_CQ_SIZE: begin
            cq_log2 <= w_data[3:0];
            cq_cons <= '0;
          end
          REG_CQ_CONS: cq_cons <= w_data[RING_IDX_W-1:0] & ring_mask(cq_log2);
          // Window select, in its own section below
          REG_CT_SEL, REG_CT_DATA: begin
          end
          REG_IRQ_ENABLE: irq_enable <= w_data[1:0];
          REG_IRQ_COUNT: irq_count <= w_data[IRQ_COUNT_W-1:0];
          REG_IRQ_TIMER: irq_timer <= w_data[IRQ_TIMER_W-1:0];
          REG_ABORT: begin
            abort_req_valid <= 1'b1;
            abort_req_ring  <= w_data[ABORT_RING];
            abort_req_slot  <= w_data[RING_IDX_W-1:0];
          end
          // Offset tables, in their own section below
          default: begin
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Offset tables, one clock gate per register word
  // ==========================================================================
  // Read-back view over every field and nm index, zero past the table
  for (genvar bank = 0; bank < OFFSET_BANKS; bank++) begin : g_offset_read_bank
    for (genvar field = 0; field < OFFSET_FIELD_SPAN; field++) begin : g_offset_read_field
      for (genvar nm = 0; nm < OFFSET_NM_SPAN; nm++) begin : g_offset_read_nm
        if ((field < OFFSET_FIELDS) && (nm <= OFFSET_NM_MAX)) begin : g_kept
          assign offset_read[bank][field][nm] = offset_table[bank][field][nm];
        end else begin : g_past
          assign offset_read[bank][field][nm] = '0;
        end
      end
    end
  end

  for (genvar bank = 0; bank < OFFSET_BANKS; bank++) begin : g_offset_bank
    for (genvar field = 0; field < OFFSET_FIELDS; field++) begin : g_offset_field
      for (genvar nm = 0; nm < OFFSET_NM_MIN; nm++) begin : g_unused
        assign offset_table[bank][field][nm] = '0;
      end

      for (genvar word = 0; word < OFFSET_WORDS; word++) begin : g_offset_word
        logic word_write;
        logic word_clk;

        assign word_write = wr_do && off_hit_w && (off_bank_w == 1'(bank))
                         && (off_field_w == 2'(field)) && (off_word_w == 3'(word));

        bxb_clk_gate u_gate (
            .clk        (clk),
            .enable     (word_write),
            .test_enable(1'b0),
            .clk_gated  (word_clk)
        );

        for (genvar nibble = 0; nibble < 8; nibble++) begin : g_nibble
          localparam int unsigned NM = word * 8 + nibble;

          if ((NM >= OFFSET_NM_MIN) && (NM <= OFFSET_NM_MAX)) begin : g_entry
            offset_t value;

            always_ff @(posedge word_clk or negedge rst_n) begin
              if (!rst_n) begin
                value <= (bank == OFFSET_BANK_MM)
                    ? offset_t'(bxb_offset_table_pkg::OFFSET_MM_RESET[field][NM])
                    : offset_t'(bxb_offset_table_pkg::OFFSET_RESET[field][NM]);
              end else begin
                value <= w_data[nibble*4+:4];
              end
            end

            assign offset_table[bank][field][NM] = value;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Code-table window
  // ==========================================================================
  logic [       CODE_W-1:0] ct_sel_code_next;
  logic [CT_WORD_IDX_W-1:0] ct_sel_word_next;

  always_comb begin
    ct_sel_code_next = ct_sel_code;
    ct_sel_word_next = ct_sel_word;
    if (wr_do && (aw_addr == REG_CT_SEL)) begin
      ct_sel_code_next = w_data[CODE_W-1:0];
      ct_sel_word_next = w_data[CT_SEL_WORD+:CT_WORD_IDX_W];
    end
    if (win_wr_valid || win_rd_valid) begin
      ct_sel_word_next = ct_sel_word + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_sel_code <= '0;
      ct_sel_word <= '0;
    end else begin
      ct_sel_code <= ct_sel_code_next;
      ct_sel_word <= ct_sel_word_next;
    end
  end

  // The code table registers its RAM read address, so a window read is
  // requested one cycle before rd_go
  logic rd_window_next;
  logic win_rd_ahead;

  assign rd_window_next = (ar_addr_next == REG_CT_DATA)
                       && (32'(ct_sel_code_next) < CFG.codes)
                       && (32'(ct_sel_word_next) <= CT_BLOCKS_MAX);
  assign win_rd_ahead = rd_go_next && rd_window_next;

  // ==========================================================================
  // Interrupts and counters
  // ==========================================================================
  logic [IRQ_COUNT_W-1:0] unsignalled;
  logic [IRQ_COUNT_W-1:0] unsignalled_next;
  logic                   count_write;
  logic                   timer_write;
  logic [IRQ_COUNT_W-1:0] count_next;
  logic [IRQ_TIMER_W-1:0] timer_next;
  logic [IRQ_COUNT_W-1:0] threshold;
  logic [IRQ_TIMER_W-1:0] elapsed;
  logic                   fire_count;
  logic                   fire_timer;
  logic [            1:0] irq_clear;

  // Both events compare against the settings that the edge leaves in the
  // registers, so a write that lowers IRQ_COUNT or IRQ_TIMER below what has
  // already been reached sets CPL at its own edge
  assign count_write      = wr_do && (aw_addr == REG_IRQ_COUNT);
  assign timer_write      = wr_do && (aw_addr == REG_IRQ_TIMER);
  assign count_next       = count_write ? w_data[IRQ_COUNT_W-1:0] : irq_count;
  assign timer_next       = timer_write ? w_data[IRQ_TIMER_W-1:0] : irq_timer;
  assign threshold        = (count_next == '0) ? IRQ_COUNT_W'(1) : count_next;
  assign unsignalled_next = (cpl_event && (unsignalled != '1)) ? unsignalled + 1'b1 : unsignalled;
  assign fire_count       = (unsignalled_next >= threshold);
  assign fire_timer       = (unsignalled != '0) && (timer_next != '0) && (elapsed >= timer_next);
  assign irq_cpl_set      = fire_count || fire_timer;
  assign irq_clear        = (wr_do && (aw_addr == REG_IRQ_STATUS)) ? w_data[1:0] : 2'b00;
  assign irq              = ((irq_status & irq_enable) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status   <= '0;
      unsignalled  <= '0;
      elapsed      <= '0;
      cnt_done     <= '0;
      cnt_dec_fail <= '0;
      cnt_crc_fail <= '0;
      cnt_bus_err  <= '0;
      cnt_aborted  <= '0;
      cnt_invalid  <= '0;
    end else begin
      irq_status[IRQ_CPL] <= irq_cpl_set || (irq_status[IRQ_CPL] && !irq_clear[IRQ_CPL]);
      irq_status[IRQ_ERR] <= cpl_error_event || (irq_status[IRQ_ERR] && !irq_clear[IRQ_ERR]);

      if (irq_cpl_set) begin
        unsignalled <= '0;
        elapsed     <= '0;
      end else begin
        unsignalled <= unsignalled_next;
        if (unsignalled_next != '0) begin
          elapsed <= elapsed + 1'b1;
        end
      end

      if (cnt_clear) begin
        cnt_done     <= '0;
        cnt_dec_fail <= '0;
        cnt_crc_fail <= '0;
        cnt_bus_err  <= '0;
        cnt_aborted  <= '0;
        cnt_invalid  <= '0;
      end else if (cpl_event) begin
        cnt_done <= cnt_done + 1'b1;
        case (cpl_status)
          ST_DECODE_FAIL:                            cnt_dec_fail <= cnt_dec_fail + 1'b1;
          ST_CRC_FAIL:                               cnt_crc_fail <= cnt_crc_fail + 1'b1;
          ST_DESC_ERR, ST_BUS_ERR:                   cnt_bus_err <= cnt_bus_err + 1'b1;
          ST_ABORTED:                                cnt_aborted <= cnt_aborted + 1'b1;
          ST_INVALID, ST_BAD_CODE, ST_NOT_ENCODABLE: cnt_invalid <= cnt_invalid + 1'b1;
          default:                                   ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Job flow
  // ==========================================================================
  logic       [CODE_W-1:0] lookup_code;
  ct_lookup_t              lookup;
  logic                    hold_valid;
  logic       [CODE_W-1:0] hold_code;
  logic                    hold_slot;
  logic       [       1:0] release_valid;
  logic       [CODE_W-1:0] release_code  [2];
  logic                    release_slot  [2];

  bxb_regs_jobs #(
      .CFG         (CFG),
      .RESULT_PORTS(RESULT_PORTS),
      .job_t       (job_t),
      .result_t    (result_t),
      .enc_job_t   (enc_job_t),
      .enc_result_t(enc_result_t),
      .dma_cmd_t   (dma_cmd_t),
      .dma_rdata_t (dma_rdata_t),
      .dma_wdata_t (dma_wdata_t),
      .dma_wrsp_t  (dma_wrsp_t)
  ) u_jobs (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring_enable     (ring_enable),
      .ring_base       (ring_base),
      .ring_log2       (ring_log2),
      .ring_prod       (ring_prod),
      .ring_clear      (ring_clear),
      .cq_base         (cq_base),
      .cq_log2         (cq_log2),
      .cq_cons         (cq_cons),
      .cq_clear        (cq_clear),
      .offset_table    (offset_table),
      .abort_req_valid (abort_req_valid),
      .abort_req_ring  (abort_req_ring),
      .abort_req_slot  (abort_req_slot),
      .ring_cons       (ring_cons),
      .ring_active     (ring_active),
      .in_flight       (in_flight),
      .idle            (idle),
      .cq_prod         (cq_prod),
      .cq_full         (cq_full),
      .global_err      (global_err),
      .cpl_event       (cpl_event),
      .cpl_status      (cpl_status),
      .cpl_error_event (cpl_error_event),
      .lookup_code     (lookup_code),
      .lookup          (lookup),
      .hold_valid      (hold_valid),
      .hold_code       (hold_code),
      .hold_slot       (hold_slot),
      .release_valid   (release_valid),
      .release_code    (release_code),
      .release_slot    (release_slot),
      .desc_cmd_valid  (desc_cmd_valid),
      .desc_cmd_ready  (desc_cmd_ready),
      .desc_cmd        (desc_cmd),
      .desc_data_valid (desc_data_valid),
      .desc_data_ready (desc_data_ready),
      .desc_data       (desc_data),
      .cpl_cmd_valid   (cpl_cmd_valid),
      .cpl_cmd_ready   (cpl_cmd_ready),
      .cpl_cmd         (cpl_cmd),
      .cpl_data_valid  (cpl_data_valid),
      .cpl_data_ready  (cpl_data_ready),
      .cpl_data        (cpl_data),
      .cpl_rsp_valid   (cpl_rsp_valid),
      .cpl_rsp_ready   (cpl_rsp_ready),
      .cpl_rsp         (cpl_rsp),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job             (job),
      .result_valid    (result_valid),
      .result          (result),
      .abort_valid     (abort_valid),
      .abort_seq       (abort_seq),
      .enc_job_valid   (enc_job_valid),
      .enc_job_ready   (enc_job_ready),
      .enc_job         (enc_job),
      .enc_job_aborted (enc_job_aborted),
      .enc_result_valid(enc_result_valid),
      .enc_result_ready(enc_result_ready),
      .enc_result      (enc_result)
  );

  bxb_codetab #(
      .CFG      (CFG),
      .ct_req_t (ct_req_t),
      .ct_rsp_t (ct_rsp_t),
      .enc_req_t(enc_req_t),
      .enc_rsp_t(enc_rsp_t)
  ) u_codetab (
      .clk           (clk),
      .rst_n         (rst_n),
      .win_wr_valid  (win_wr_valid),
      .win_wr_code   (ct_sel_code),
      .win_wr_word   (ct_sel_word),
      .win_wr_data   (w_data[CT_WORD_W-1:0]),
      .win_rd_valid  (win_rd_ahead),
      .win_rd_code   (ct_sel_code_next),
      .win_rd_word   (ct_sel_word_next),
      .win_rd_data   (win_rd_data),
      .commit_valid  (commit_valid),
      .commit_mask   (commit_codes),
      .code_active   (code_active),
      .code_valid    (code_valid),
      .code_encodable(code_encodable),
      .code_busy     (code_busy),
      .lookup_code   (lookup_code),
      .lookup        (lookup),
      .hold_valid    (hold_valid),
      .hold_code     (hold_code),
      .hold_slot     (hold_slot),
      .release_valid (release_valid),
      .release_code  (release_code),
      .release_slot  (release_slot),
      .ct_req_valid  (ct_req_valid),
      .ct_req        (ct_req),
      .ct_rsp_valid  (ct_rsp_valid),
      .ct_rsp        (ct_rsp),
      .enc_req_valid (enc_ct_req_valid),
      .enc_req_ready (enc_ct_req_ready),
      .enc_req       (enc_ct_req),
      .enc_rsp_valid (enc_ct_rsp_valid),
      .enc_rsp       (enc_ct_rsp)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // Sampling the reset in disable iff is not a synchronous use of it
  logic                     win_rd_ahead_q;
  logic [       CODE_W-1:0] win_rd_code_q;
  logic [CT_WORD_IDX_W-1:0] win_rd_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_rd_ahead_q <= 1'b0;
      win_rd_code_q  <= '0;
      win_rd_word_q  <= '0;
    end else begin
      win_rd_ahead_q <= win_rd_ahead;
      win_rd_code_q  <= ct_sel_code_next;
      win_rd_word_q  <= ct_sel_word_next;
    end
  end

  a_window_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) win_rd_ahead_q == win_rd_valid)
  else $error("bxb_regs: window read requested ahead differs from the read performed");

  a_window_select_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
                   win_rd_valid |-> ((win_rd_code_q == ct_sel_code) && (win_rd_word_q == ct_sel_word)))
  else $error("bxb_regs: window word requested ahead differs from the selected word");

  // Each bank changes only at a write to it
  localparam int unsigned BANK_BITS = OFFSET_FIELDS * (OFFSET_NM_MAX + 1) * OFFSET_W;

  logic [OFFSET_BANKS-1:0][BANK_BITS-1:0] bank_bits;

  always_comb begin
    for (int bank = 0; bank < OFFSET_BANKS; bank++) begin
      for (int field = 0; field < OFFSET_FIELDS; field++) begin
        for (int nm = 0; nm <= OFFSET_NM_MAX; nm++) begin
          bank_bits[bank][(field*(OFFSET_NM_MAX+1)+nm)*OFFSET_W+:OFFSET_W] =
              offset_table[bank][field][nm];
        end
      end
    end
  end

  logic [OFFSET_BANKS-1:0] bank_write;

  assign bank_write = (wr_do && off_hit_w) ? (OFFSET_BANKS'(1) << off_bank_w) : '0;

  for (genvar bank = 0; bank < OFFSET_BANKS; bank++) begin : g_bank_assert
    a_bank_kept :
    assert property (@(posedge clk) disable iff (!rst_n) !bank_write[bank] |=> $stable(
        bank_bits[bank]
    ))
    else $error("bxb_regs: offset bank %0d changed without a write to it", bank);
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
