// ============================================================================
// bxb_tb_irq_model.svh : interrupt coalescing model and irq checker
// ============================================================================

// Sample n is taken one time unit after falling edge n. A handshake seen in
// sample n takes effect at the next rising edge, so its result shows in
// sample n + 1. The register port is observed at the interface, so every
// access of every thread is modelled, whoever made it.
class bxb_tb_irq_model;
  // edges from the record's write response to the edge that counts it
  localparam int unsigned CPL_COUNT_DELAY = 3;

  bxb_tb_env                    env;
  virtual bxb_tb_axil_if        vif;

  // settings as written
  int unsigned                  count_setting;
  int unsigned                  timer_setting;
  bit                    [ 1:0] enable;

  // coalescing state
  bit                           cpl;
  int unsigned                  pending;
  bit                           timer_on;
  longint unsigned              timer_start;
  bit                           set_next;
  bit                           set_by_timer;
  longint unsigned              sample;
  int unsigned                  responses_seen;
  int unsigned                  latency;
  longint unsigned              arrival_sample           [$];

  // samples from a due event to a late rise of irq
  longint unsigned              late_event;
  bit                           late_open;
  int unsigned                  late_rises[int unsigned];

  // register accesses in progress
  bit                           aw_done;
  bit                           w_done;
  bit                           write_open;
  bit                           response_seen;
  bit                    [31:0] write_address;
  bit                    [31:0] write_data;
  bit                           clear_open;
  bit                           clear_used;
  bit                           clear_explained;
  bit                           read_open;
  bit                    [31:0] read_address;
  bit                           read_saw_zero;
  bit                           read_saw_one;

  // run summary
  int unsigned                  count_events;
  int unsigned                  timer_events;
  int unsigned                  status_reads;
  int unsigned                  clears;
  int unsigned                  coincident_clears;
  int unsigned                  errors;

  function new(bxb_tb_env env);
    this.env = env;
    vif      = env.vif;
    if (!$value$plusargs("irq_latency=%d", latency)) latency = CPL_COUNT_DELAY;
    reset_state();
  endfunction

  function void reset_state();
    count_setting  = 1;
    timer_setting  = 0;
    enable         = '0;
    cpl            = 0;
    pending        = 0;
    timer_on       = 0;
    set_next       = 0;
    aw_done        = 0;
    w_done         = 0;
    write_open     = 0;
    response_seen  = 0;
    clear_open     = 0;
    read_open      = 0;
    late_open      = 0;
    responses_seen = env.mem.cpl_ok_time.size();
    arrival_sample.delete();
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 20) env.fail($sformatf("interrupt model, sample %0d: %s", sample, what));
  endfunction

  function bit quiet();
    return pending == 0 && !timer_on && !set_next && arrival_sample.size() == 0;
  endfunction

  function void summary();
    $display("irq: %0d count events, %0d timer events, %0d IRQ_STATUS reads, %0d clears seen",
             count_events, timer_events, status_reads, clears);
    if (late_rises.size() > 0)
      $display("irq: late rises by samples after the due event %p", late_rises);
    if (errors > 20)
      env.fail($sformatf("interrupt model: %0d further errors not printed", errors - 20));
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      #1;
      if (!vif.rst_n) begin
        reset_state();
        continue;
      end
      step();
    end
  endtask

  // ==========================================================================
  // One sample
  // ==========================================================================
  local function void step();
    logic irq = vif.irq;
    bit   enable_open = write_open && write_address[11:0] == REG_IRQ_ENABLE[11:0];
    sample ++;

    // CPL after the last edge
    if (set_next) begin
      cpl = 1;
      if (clear_open) clear_explained = 1;
    end else if (clear_open && !clear_used && cpl && enable[0] && !enable_open && irq === 1'b0) begin
      cpl        = 0;
      clear_used = 1;
      clears++;
    end
    if (clear_open && !cpl) clear_explained = 1;

    if (late_open && irq === 1'b1) begin
      late_rises[int'(sample-late_event)]++;
      late_open = 0;
    end

    // irq follows IRQ_STATUS & IRQ_ENABLE in the same cycle
    if (!(enable_open && cpl) && irq !== (cpl & enable[0])) begin
      if (irq === 1'b0 && set_next) begin
        late_open  = 1;
        late_event = sample;
      end
      fail($sformatf(
           "irq %b, expected %b (CPL %b, %0d pending, IRQ_COUNT %0d, IRQ_TIMER %0d, %s, last response at %0t)",
           irq,
           cpl & enable[0],
           cpl,
           pending,
           count_setting,
           timer_setting,
           set_next ? (set_by_timer ? "timer event due" : "count event due") : "no event due",
           (env.mem.cpl_ok_time.size() > 0) ? env.mem.cpl_ok_time[$] : 0
           ));
      if (enable[0] && !enable_open) cpl = irq;
    end

    observe_read();
    observe_write();
    coalesce();
  endfunction

  // ==========================================================================
  // Register port
  // ==========================================================================
  // A read returns the value of one sample between its address and data
  // handshakes.
  local function void observe_read();
    if (vif.arvalid && vif.arready) begin
      read_open     = 1;
      read_address  = vif.araddr;
      read_saw_zero = 0;
      read_saw_one  = 0;
    end
    if (read_open) begin
      if (cpl) read_saw_one = 1;
      else read_saw_zero = 1;
    end
    if (read_open && vif.rvalid && vif.rready) begin
      read_open = 0;
      if (read_address[11:0] == REG_IRQ_STATUS[11:0] && vif.rresp == AXI_OKAY) begin
        status_reads++;
        if (vif.rdata[31:1] != 0) fail($sformatf("IRQ_STATUS reads %h", vif.rdata));
        if (vif.rdata[0] ? !read_saw_one : !read_saw_zero) begin
          fail($sformatf(
               "IRQ_STATUS.CPL reads %b, the model held %b during the read", vif.rdata[0], cpl));
        end
      end
    end
  endfunction

  // A write is performed at one edge between its last request handshake and
  // the first sample of its response.
  local function void observe_write();
    if (vif.awvalid && vif.awready) begin
      aw_done       = 1;
      write_address = vif.awaddr;
    end
    if (vif.wvalid && vif.wready) begin
      w_done     = 1;
      write_data = vif.wdata;
    end
    if (aw_done && w_done && !write_open) begin
      write_open    = 1;
      response_seen = 0;
      open_write();
    end
    if (write_open && vif.bvalid && !response_seen) begin
      response_seen = 1;
      if (vif.bresp == AXI_OKAY) close_write();
      clear_open = 0;
    end
    if (vif.bvalid && vif.bready) begin
      aw_done    = 0;
      w_done     = 0;
      write_open = 0;
    end
  endfunction

  local function void open_write();
    case (write_address[11:0])
      REG_IRQ_STATUS[11:0]: begin
        if (write_data[0]) begin
          if (cpl && !enable[0]) fail("W1C of CPL while it is masked, which the model cannot see");
          clear_open      = 1;
          clear_used      = 0;
          clear_explained = !cpl;
        end
      end
      REG_IRQ_COUNT[11:0], REG_IRQ_TIMER[11:0]: begin
        if (!quiet()) fail("coalescing setting written with completions pending");
      end
      default: ;
    endcase
  endfunction

  local function void close_write();
    case (write_address[11:0])
      REG_IRQ_STATUS[11:0]: begin
        if (clear_open && !clear_used && !clear_explained) begin
          fail("W1C of IRQ_STATUS.CPL left it set with no new event");
        end
        if (clear_open && clear_explained && cpl) coincident_clears++;
      end
      REG_IRQ_COUNT[11:0]: begin
        if (!quiet()) fail("completion counted while IRQ_COUNT was written");
        count_setting = 32'(write_data[7:0]);
      end
      REG_IRQ_TIMER[11:0]: begin
        if (!quiet()) fail("completion counted while IRQ_TIMER was written");
        timer_setting = 32'(write_data[23:0]);
      end
      REG_IRQ_ENABLE[11:0]: enable = write_data[1:0];
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Coalescing
  // ==========================================================================
  // A response seen in sample n is counted at the edge that ends sample
  // n + latency. The timer event falls IRQ_TIMER edges after the edge that
  // counted the first completion, and a completion counted at the edge of an
  // event is signalled by that event.
  local function void coalesce();
    int unsigned arrived = 0;
    bit          expired;
    while (responses_seen < env.mem.cpl_ok_time.size()) begin
      arrival_sample.push_back(sample);
      responses_seen++;
    end
    while (arrival_sample.size() > 0 && arrival_sample[0] + latency <= sample) begin
      void'(arrival_sample.pop_front());
      arrived++;
    end
    set_next     = 0;
    set_by_timer = 0;
    expired      = timer_on && timer_setting != 0 && sample - timer_start >= timer_setting;
    if (arrived > 0 && pending == 0 && !timer_on) begin
      timer_on    = 1;
      timer_start = sample;
    end
    pending += arrived;
    if (pending != 0 && pending >= ((count_setting == 0) ? 1 : count_setting)) begin
      set_next = 1;
      count_events++;
    end else if (expired) begin
      set_next     = 1;
      set_by_timer = 1;
      timer_events++;
    end
    if (set_next) begin
      pending  = 0;
      timer_on = 0;
    end
  endfunction
endclass
