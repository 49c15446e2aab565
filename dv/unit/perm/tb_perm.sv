// ============================================================================
// tb_perm.sv : shifters and GF multiply or divide against the field
// ============================================================================

module tb_perm;

  import bxb_pkg::*;
  import bxb_sched_pkg::rd_ctl_t;

  localparam cfg_t CFG = CFG_DEFAULT;
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned CYCLES_MAX = 20000;
  localparam int unsigned RANDOM_CYCLES = 3000;

  typedef logic [15:0] tag_t;

  logic                   clk;
  logic                   rst_n;
  field_e                 field;
  logic                   rd_in_valid;
  logic      [LANE_W-1:0] rd_in_rot;
  tag_t                   rd_in_tag;
  rd_ctl_t                rd_in_ctl;
  beat_t                  rd_in_v1      [LANES];
  beat_t                  rd_in_v2      [LANES];
  count_t                 rd_in_count1  [LANES];
  count_t                 rd_in_count2  [LANES];
  beat_t                  rd_in_intr    [LANES];
  chan_t                  rd_in_chan    [LANES];
  logic                   rd_out_valid;
  tag_t                   rd_out_tag;
  vnu_req_t               rd_out_req    [LANES];
  logic                   soft_busy;
  logic                   mul_in_valid;
  sym_t                   mul_in_h;
  tag_t                   mul_in_tag;
  msg_beat_t              mul_in_msg    [LANES];
  logic                   mul_out_valid;
  tag_t                   mul_out_tag;
  msg_beat_t              mul_out_msg   [LANES];
  logic                   div_in_valid;
  sym_t                   div_in_h;
  logic      [LANE_W-1:0] div_in_rot;
  tag_t                   div_in_tag;
  cnp_beat_t              div_in_msg    [LANES];
  logic                   div_out_valid;
  tag_t                   div_out_tag;
  cnp_beat_t              div_out_msg   [LANES];

  bxb_perm #(
      .CFG      (CFG),
      .rd_tag_t (tag_t),
      .mul_tag_t(tag_t),
      .div_tag_t(tag_t)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .field        (field),
      .rd_in_valid  (rd_in_valid),
      .rd_in_rot    (rd_in_rot),
      .rd_in_tag    (rd_in_tag),
      .rd_in_ctl    (rd_in_ctl),
      .rd_in_v1     (rd_in_v1),
      .rd_in_v2     (rd_in_v2),
      .rd_in_count1 (rd_in_count1),
      .rd_in_count2 (rd_in_count2),
      .rd_in_intr   (rd_in_intr),
      .rd_in_chan   (rd_in_chan),
      .rd_out_valid (rd_out_valid),
      .rd_out_tag   (rd_out_tag),
      .rd_out_req   (rd_out_req),
      .soft_busy    (soft_busy),
      .mul_in_valid (mul_in_valid),
      .mul_in_h     (mul_in_h),
      .mul_in_tag   (mul_in_tag),
      .mul_in_msg   (mul_in_msg),
      .mul_out_valid(mul_out_valid),
      .mul_out_tag  (mul_out_tag),
      .mul_out_msg  (mul_out_msg),
      .div_in_valid (div_in_valid),
      .div_in_h     (div_in_h),
      .div_in_rot   (div_in_rot),
      .div_in_tag   (div_in_tag),
      .div_in_msg   (div_in_msg),
      .div_out_valid(div_out_valid),
      .div_out_tag  (div_out_tag),
      .div_out_msg  (div_out_msg)
  );

  // ==========================================================================
  // Field reference, shift and add
  // ==========================================================================
  function automatic int field_m(field_e f);
    return (f == GF16) ? 4 : (f == GF64) ? 6 : 8;
  endfunction

  function automatic int field_poly(field_e f);
    return (f == GF16) ? 'h13 : (f == GF64) ? 'h43 : 'h11d;
  endfunction

  function automatic int gf_mul(int a, int b, field_e f);
    int m;
    int product;
    m       = field_m(f);
    product = 0;
    for (int i = 0; i < m; i++) begin
      if (((b >> i) & 1) != 0) product = product ^ a;
      a = a << 1;
      if ((a & (1 << m)) != 0) a = a ^ field_poly(f);
    end
    return product;
  endfunction

  // ==========================================================================
  // Clock, watchdog, errors
  // ==========================================================================
  int unsigned cycles;
  int unsigned errors;
  int unsigned checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLES_MAX) begin
      $display("FAIL perm: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $error("perm: %s", what);
  endtask

  // ==========================================================================
  // Expected outputs
  // ==========================================================================
  typedef struct {
    tag_t     tag;
    vnu_req_t req[LANES];
  } rd_exp_t;

  typedef struct {
    tag_t      tag;
    msg_beat_t msg[LANES];
  } mul_exp_t;

  typedef struct {
    tag_t      tag;
    field_e    field;
    sym_t      h;
    cnp_beat_t msg[LANES];
  } div_exp_t;

  rd_exp_t  rd_queue [$];
  mul_exp_t mul_queue[$];
  div_exp_t div_queue[$];

  always @(posedge clk) begin
    if (rst_n && rd_out_valid) begin
      if (rd_queue.size() == 0) begin
        fail("read shifter output without input");
      end else begin
        rd_exp_t exp;
        exp = rd_queue.pop_front();
        checks++;
        if (rd_out_tag != exp.tag) fail("read shifter tag");
        for (int k = 0; k < LANES; k++) begin
          if (rd_out_req[k] !== exp.req[k]) fail($sformatf("read shifter lane %0d", k));
        end
      end
    end
    if (rst_n && mul_out_valid) begin
      if (mul_queue.size() == 0) begin
        fail("multiply output without input");
      end else begin
        mul_exp_t exp;
        exp = mul_queue.pop_front();
        checks++;
        if (mul_out_tag != exp.tag) fail("multiply tag");
        for (int k = 0; k < LANES; k++) begin
          if (mul_out_msg[k] !== exp.msg[k]) begin
            fail($sformatf("multiply lane %0d got %h expected %h", k, mul_out_msg[k], exp.msg[k]));
          end
        end
      end
    end
    if (rst_n && div_out_valid) begin
      if (div_queue.size() == 0) begin
        fail("divide output without input");
      end else begin
        div_exp_t exp;
        exp = div_queue.pop_front();
        checks++;
        if (div_out_tag != exp.tag) fail("divide tag");
        // The quotient times h must give the input back, inside the field
        for (int b = 0; b < LANES; b++) begin
          if (div_out_msg[b].first !== exp.msg[b].first || div_out_msg[b].last !== exp.msg[b].last ||
              div_out_msg[b].count !== exp.msg[b].count) begin
            fail($sformatf("divide flags bank %0d", b));
          end
          if (gf_mul(
                  int'(div_out_msg[b].decision), int'(exp.h), exp.field
              ) != int'(exp.msg[b].decision) || int'(div_out_msg[b].decision) >= (1 << field_m(
                  exp.field
              ))) begin
            fail($sformatf("divide decision bank %0d", b));
          end
          for (int e = 0; e < BEAT_ENTRIES; e++) begin
            if (div_out_msg[b].entries[e].ldr !== exp.msg[b].entries[e].ldr || gf_mul(
                    int'(div_out_msg[b].entries[e].sym), int'(exp.h), exp.field
                ) != int'(exp.msg[b].entries[e].sym) ||
                    int'(div_out_msg[b].entries[e].sym) >= (1 << field_m(
                    exp.field
                ))) begin
              fail($sformatf("divide bank %0d entry %0d h %0d", b, e, exp.h));
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic sym_t random_sym(field_e f);
    return sym_t'($urandom_range(0, (1 << field_m(f)) - 1));
  endfunction

  function automatic sym_t random_h(field_e f);
    return sym_t'($urandom_range(1, (1 << field_m(f)) - 1));
  endfunction

  function automatic beat_t random_beat();
    logic [$bits(beat_t)-1:0] bits;
    for (int w = 0; w < $bits(beat_t); w += 32) bits[w+:32] = $urandom();
    return beat_t'(bits);
  endfunction

  function automatic chan_t random_chan();
    logic [$bits(chan_t)-1:0] bits;
    for (int w = 0; w < $bits(chan_t); w += 32) bits[w+:32] = $urandom();
    return chan_t'(bits);
  endfunction

  // Request of one bank as the VNU must see it. An absent list, and V2 of a
  // beat below dv 3, read as empty. Pass 2 takes V1 from the intrinsic word
  // and its count from the low bits of the channel record, and a soft beat
  // carries no channel record.
  function automatic vnu_req_t bank_request(int b);
    vnu_req_t  req;
    soft_rec_t rec;
    rec           = soft_rec_t'(rd_in_chan[b][$bits(soft_rec_t)-1:0]);
    req.first     = rd_in_ctl.first;
    req.last      = rd_in_ctl.last;
    req.dv        = rd_in_ctl.dv;
    req.absent1   = rd_in_ctl.absent1;
    req.absent2   = rd_in_ctl.absent2;
    req.intr      = rd_in_intr[b];
    req.soft_pass = rd_in_ctl.soft_pass;
    req.chan      = rd_in_ctl.soft_pass ? chan_t'(0) : rd_in_chan[b];
    if (rd_in_ctl.pass2) begin
      req.v1     = rd_in_intr[b];
      req.count1 = rec.count;
    end else if (rd_in_ctl.absent1) begin
      req.v1     = '0;
      req.count1 = '0;
    end else begin
      req.v1     = rd_in_v1[b];
      req.count1 = rd_in_count1[b];
    end
    if (rd_in_ctl.absent2 || rd_in_ctl.dv != 2'd3) begin
      req.v2     = '0;
      req.count2 = '0;
    end else begin
      req.v2     = rd_in_v2[b];
      req.count2 = rd_in_count2[b];
    end
    return req;
  endfunction

  int unsigned rd_pass2;
  int unsigned rd_absent1;
  int unsigned rd_absent2;
  int unsigned rd_soft;

  task automatic drive_read(input bit valid);
    rd_exp_t exp;
    rd_in_valid         = valid;
    rd_in_rot           = LANE_W'($urandom());
    rd_in_tag           = tag_t'($urandom());
    rd_in_ctl.first     = 1'($urandom());
    rd_in_ctl.last      = 1'($urandom());
    rd_in_ctl.dv        = 2'($urandom());
    rd_in_ctl.absent1   = ($urandom_range(0, 3) == 0);
    rd_in_ctl.absent2   = ($urandom_range(0, 3) == 0);
    rd_in_ctl.soft_pass = ($urandom_range(0, 3) == 0);
    rd_in_ctl.pass2     = ($urandom_range(0, 3) == 0);
    for (int b = 0; b < LANES; b++) begin
      rd_in_v1[b]     = random_beat();
      rd_in_v2[b]     = random_beat();
      rd_in_count1[b] = count_t'($urandom());
      rd_in_count2[b] = count_t'($urandom());
      rd_in_intr[b]   = random_beat();
      rd_in_chan[b]   = random_chan();
    end
    if (valid) begin
      exp.tag = rd_in_tag;
      for (int k = 0; k < LANES; k++) exp.req[k] = bank_request((k + int'(rd_in_rot)) % LANES);
      rd_queue.push_back(exp);
      rd_pass2 += rd_in_ctl.pass2;
      rd_absent1 += rd_in_ctl.absent1 && !rd_in_ctl.pass2;
      rd_absent2 += rd_in_ctl.absent2 && rd_in_ctl.dv == 2'd3;
      rd_soft += rd_in_ctl.soft_pass;
    end
  endtask

  // Multiply every x of the field when sweep is set, else random symbols. A
  // beat of a soft pass goes to the message memory, never to the multiply.
  int unsigned mul_soft;

  task automatic drive_mul(input bit valid, input bit sweep, input sym_t h_value,
                           input bit soft_beat = 1'b0);
    mul_exp_t exp;
    soft_busy    = soft_beat;
    mul_in_valid = valid;
    mul_in_h     = h_value;
    mul_in_tag   = tag_t'($urandom());
    for (int k = 0; k < LANES; k++) begin
      mul_in_msg[k].first = 1'($urandom());
      mul_in_msg[k].last  = 1'($urandom());
      mul_in_msg[k].count = count_t'($urandom_range(1, 32));
      for (int e = 0; e < BEAT_ENTRIES; e++) begin
        mul_in_msg[k].entries[e].sym = sweep ?
            sym_t'((k * BEAT_ENTRIES + e) % (1 << field_m(field))) : random_sym(field);
        mul_in_msg[k].entries[e].ldr = ldr_t'($urandom());
      end
    end
    if (valid && soft_beat) mul_soft++;
    if (valid && !soft_beat) begin
      exp.tag = mul_in_tag;
      for (int k = 0; k < LANES; k++) begin
        exp.msg[k] = mul_in_msg[k];
        for (int e = 0; e < BEAT_ENTRIES; e++) begin
          exp.msg[k].entries[e].sym =
              sym_t'(gf_mul(int'(mul_in_msg[k].entries[e].sym), int'(h_value), field));
        end
      end
      mul_queue.push_back(exp);
    end
  endtask

  task automatic drive_div(input bit valid, input bit sweep, input sym_t h_value);
    div_exp_t exp;
    div_in_valid = valid;
    div_in_h     = h_value;
    div_in_rot   = LANE_W'($urandom());
    div_in_tag   = tag_t'($urandom());
    for (int k = 0; k < LANES; k++) begin
      div_in_msg[k].first    = 1'($urandom());
      div_in_msg[k].last     = 1'($urandom());
      div_in_msg[k].count    = count_t'($urandom_range(1, 32));
      div_in_msg[k].decision = random_sym(field);
      for (int e = 0; e < BEAT_ENTRIES; e++) begin
        div_in_msg[k].entries[e].sym = sweep ?
            sym_t'((k * BEAT_ENTRIES + e) % (1 << field_m(field))) : random_sym(field);
        div_in_msg[k].entries[e].ldr = ldr_t'($urandom());
      end
    end
    if (valid) begin
      exp.tag   = div_in_tag;
      exp.field = field;
      exp.h     = h_value;
      for (int b = 0; b < LANES; b++) begin
        exp.msg[b] = div_in_msg[(b+LANES-int'(div_in_rot))%LANES];
      end
      div_queue.push_back(exp);
    end
  endtask

  initial begin
    field_e fields[3];
    fields     = '{GF16, GF64, GF256};
    errors     = 0;
    checks     = 0;
    cycles     = 0;
    rd_pass2   = 0;
    rd_absent1 = 0;
    rd_absent2 = 0;
    rd_soft    = 0;
    mul_soft   = 0;
    rst_n      = 1'b1;
    #1 rst_n = 1'b0;
    field = GF16;
    drive_read(1'b0);
    drive_mul(1'b0, 1'b0, 1);
    drive_div(1'b0, 1'b0, 1);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);

    // Every coefficient on every symbol of each field
    foreach (fields[f]) begin
      #1;
      field = fields[f];
      for (int h = 1; h < (1 << field_m(field)); h++) begin
        if (h > 1) #1;
        drive_read(1'b1);
        drive_mul(1'b1, 1'b1, sym_t'(h));
        drive_div(1'b1, 1'b1, sym_t'(h));
        @(posedge clk);
      end
    end

    // Random traffic with bubbles and field changes
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      #1;
      if ($urandom_range(0, 63) == 0) field = fields[$urandom_range(0, 2)];
      drive_read($urandom_range(0, 3) != 0);
      drive_mul($urandom_range(0, 3) != 0, 1'b0, random_h(field), $urandom_range(0, 4) == 0);
      drive_div($urandom_range(0, 3) != 0, 1'b0, random_h(field));
      @(posedge clk);
    end
    #1;
    drive_read(1'b0);
    drive_mul(1'b0, 1'b0, 1);
    drive_div(1'b0, 1'b0, 1);
    repeat (6) @(posedge clk);

    if (rd_queue.size() != 0 || mul_queue.size() != 0 || div_queue.size() != 0) begin
      fail("outputs missing at the end");
    end
    if (checks < 3 * RANDOM_CYCLES / 2) fail($sformatf("only %0d beats checked", checks));
    if (rd_pass2 == 0 || rd_absent1 == 0 || rd_absent2 == 0 || rd_soft == 0 || mul_soft == 0) begin
      fail($sformatf(
           "read kinds pass 2 %0d, absent %0d and %0d, soft %0d, soft VNU beats %0d",
           rd_pass2,
           rd_absent1,
           rd_absent2,
           rd_soft,
           mul_soft
           ));
    end
    if (errors == 0) begin
      $display("PASS perm (%0d beats checked)", checks);
      $finish;
    end else begin
      $display("FAIL perm: %0d errors", errors);
      $fatal(1, "perm failed");
    end
  end

endmodule
