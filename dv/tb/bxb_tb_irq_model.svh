// ============================================================================
// bxb_tb_irq_model.svh : interrupt status, enable and irq model
// ============================================================================

// Sample n is taken one time unit after falling edge n. A handshake seen in
// sample n takes effect at the next rising edge, so its result shows in
// sample n + 1. The register port is observed at the interface, so every
// access of every thread is modelled, whoever made it.
//
// A register write is performed at one edge of a window that the
// specification leaves open. The model keeps every state that some choice
// of that edge allows, and irq removes the states that it contradicts.
typedef struct packed {
  bit [1:0] status;
  bit [1:0] enable;
  bit       performed;
  bit [7:0] offset;
} bxb_tb_irq_state_t;

class bxb_tb_irq_model;
  // edges from the record's write response to the edge that counts it
  localparam int unsigned CPL_COUNT_DELAY = 3;
  localparam bit [1:0] BIT_CPL = 2'b01;
  localparam bit [1:0] BIT_ERR = 2'b10;

  bxb_tb_env                    env;
  virtual bxb_tb_axil_if        vif;

  // settings as written
  int unsigned                  count_setting;
  int unsigned                  timer_setting;

  // states of IRQ_STATUS and IRQ_ENABLE that the observations allow
  bxb_tb_irq_state_t            states                     [$];

  // coalescing state
  int unsigned                  pending;
  bit                           timer_on;
  longint unsigned              timer_start;
  bit                    [ 1:0] set_next;
  bit                    [ 1:0] set_now;
  bit                           set_by_timer;
  longint unsigned              sample;
  int unsigned                  latency;
  int unsigned                  ok_seen;
  int unsigned                  err_seen;
  longint unsigned              ok_arrival                 [$];
  longint unsigned              err_arrival                [$];

  // register write in progress
  bit                           aw_done;
  bit                           w_done;
  bit                           write_open;
  bit                           response_seen;
  bit                    [31:0] write_address;
  bit                    [31:0] write_data;
  longint unsigned              write_start;
  bit                    [ 1:0] known_set_at_open;
  bit                    [ 1:0] known_clear_enable_at_open;
  int unsigned                  race_offset                [$];
  bit                    [ 1:0] race_bits                  [$];

  // edge of a write after its last request handshake, learned from the
  // writes whose edge irq showed
  int                           perform_offset;
  int unsigned                  offset_pins[int unsigned];
  int unsigned                  offset_assumed;

  // register read in progress
  bit                           read_open;
  bit                    [31:0] read_address;
  bit                    [ 3:0] read_possible;

  // run summary
  int unsigned                  count_events;
  int unsigned                  timer_events;
  int unsigned                  err_events;
  int unsigned                  status_reads;
  int unsigned                  enable_reads;
  int unsigned                  clears                     [2];
  int unsigned                  enable_writes              [4];
  int unsigned                  unmasked_while_set         [2];
  int unsigned                  races_same_edge;
  int unsigned                  races_other_edge;
  int unsigned                  errors;

  function new(bxb_tb_env env);
    this.env = env;
    vif      = env.vif;
    if (!$value$plusargs("irq_latency=%d", latency)) latency = CPL_COUNT_DELAY;
    perform_offset = -1;
    reset_state();
  endfunction

  function void reset_state();
    bxb_tb_irq_state_t start = '0;
    start.performed = 1;
    states.delete();
    states.push_back(start);
    count_setting = 1;
    timer_setting = 0;
    pending       = 0;
    timer_on      = 0;
    set_next      = '0;
    aw_done       = 0;
    w_done        = 0;
    write_open    = 0;
    response_seen = 0;
    read_open     = 0;
    ok_seen       = env.mem.cpl_ok_time.size();
    err_seen      = env.mem.cpl_err_time.size();
    ok_arrival.delete();
    err_arrival.delete();
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 20) env.fail($sformatf("interrupt model, sample %0d: %s", sample, what));
  endfunction

  function bit quiet();
    return pending == 0 && !timer_on && set_next == 0 && ok_arrival.size() == 0 &&
        err_arrival.size() == 0;
  endfunction

  // Bits of IRQ_STATUS that are 1 in every allowed state
  function bit [1:0] status_known_set();
    bit [1:0] known = '1;
    foreach (states[i]) known &= states[i].status;
    return known;
  endfunction

  function bit [1:0] enable_known_clear();
    bit [1:0] known = '1;
    foreach (states[i]) known &= ~states[i].enable;
    return known;
  endfunction

  function string describe();
    string text = "";
    foreach (states[i]) begin
      text = {
        text,
        $sformatf(
            " {status %b enable %b%s}",
            states[i].status,
            states[i].enable,
            states[i].performed ? "" : " write not performed"
        )
      };
    end
    return text;
  endfunction

  function void summary();
    $display(
        "irq: %0d count, %0d timer and %0d error events, %0d IRQ_STATUS and %0d IRQ_ENABLE reads",
        count_events, timer_events, err_events, status_reads, enable_reads);
    $display("irq: clears of CPL %0d and ERR %0d, IRQ_ENABLE writes of 0 to 3 %p", clears[0],
             clears[1], enable_writes);
    $display("irq: CPL enabled while set %0d times, ERR %0d times", unmasked_while_set[0],
             unmasked_while_set[1]);
    $display("irq: W1C and setting event on one bit at the same edge %0d times, %0d in the window",
             races_same_edge, races_other_edge);
    $display("irq: write edges after the last request handshake %p, %0d writes placed by it",
             offset_pins, offset_assumed);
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
    sample ++;
    apply_edge();
    if (write_open && !response_seen && vif.bvalid) close_write();
    check_irq();
    observe_read();
    observe_write();
    coalesce();
  endfunction

  // Events of the edge that ended the previous sample, and the write if it
  // was performed at that edge. A W1C and a setting event at one edge leave
  // the bit set.
  local function void apply_edge();
    bxb_tb_irq_state_t branched                                                           [$];
    bit                window = write_open && !response_seen && sample - 1 >= write_start;
    set_now = set_next;
    foreach (states[i]) begin
      bxb_tb_irq_state_t state = states[i];
      if (window && !state.performed) begin
        bxb_tb_irq_state_t done = state;
        done.performed = 1;
        done.offset    = 8'(sample - 1 - write_start);
        if (write_address[11:0] == REG_IRQ_STATUS[11:0]) done.status &= ~write_data[1:0];
        if (write_address[11:0] == REG_IRQ_ENABLE[11:0]) done.enable = write_data[1:0];
        done.status |= set_now;
        branched.push_back(done);
      end
      state.status |= set_now;
      branched.push_back(state);
    end
    if (window && set_now != 0) begin
      race_offset.push_back(int'(sample - 1 - write_start));
      race_bits.push_back(set_now);
    end
    states = branched;
    merge_states();
  endfunction

  local function void merge_states();
    bxb_tb_irq_state_t kept[$];
    foreach (states[i]) begin
      bit seen = 0;
      foreach (kept[k]) if (kept[k] == states[i]) seen = 1;
      if (!seen) kept.push_back(states[i]);
    end
    states = kept;
  endfunction

  // irq is IRQ_STATUS & IRQ_ENABLE not zero, from the edge that sets a bit
  local function void check_irq();
    logic              irq = vif.irq;
    bxb_tb_irq_state_t kept          [$];
    if ($isunknown(irq)) begin
      fail("irq is unknown");
      return;
    end
    foreach (states[i]) begin
      if (((states[i].status & states[i].enable) != 0) == irq) kept.push_back(states[i]);
    end
    if (kept.size() == 0) begin
      fail($sformatf(
           "irq %b, no allowed state agrees (%s), %0d pending, IRQ_COUNT %0d, IRQ_TIMER %0d, set at the last edge %b",
           irq,
           describe(),
           pending,
           count_setting,
           timer_setting,
           set_now
           ));
      // continue from a state that agrees, to avoid repeating one error
      kept.push_back(states[0]);
      if (irq) kept[0].status |= (kept[0].enable != 0) ? kept[0].enable : 2'b00;
      else kept[0].status &= ~kept[0].enable;
    end
    states = kept;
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
      read_possible = '0;
    end
    if (read_open) begin
      foreach (states[i]) begin
        if (read_address[11:0] == REG_IRQ_ENABLE[11:0]) read_possible[states[i].enable] = 1;
        else read_possible[states[i].status] = 1;
      end
    end
    if (read_open && vif.rvalid && vif.rready) begin
      read_open = 0;
      if (vif.rresp == AXI_OKAY && (read_address[11:0] == REG_IRQ_STATUS[11:0] ||
                                    read_address[11:0] == REG_IRQ_ENABLE[11:0])) begin
        string name = (read_address[11:0] == REG_IRQ_STATUS[11:0]) ? "IRQ_STATUS" : "IRQ_ENABLE";
        if (read_address[11:0] == REG_IRQ_STATUS[11:0]) status_reads++;
        else enable_reads++;
        if (vif.rdata[31:2] != 0 || !read_possible[vif.rdata[1:0]]) begin
          fail($sformatf(
               "%s reads %h, the model allowed the values %b (bit v set for value v) during the read",
               name,
               vif.rdata,
               read_possible
               ));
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
      write_start   = sample;
      open_write();
    end
    if (vif.bvalid && vif.bready) begin
      aw_done    = 0;
      w_done     = 0;
      write_open = 0;
    end
  endfunction

  local function void open_write();
    race_offset.delete();
    race_bits.delete();
    known_set_at_open          = status_known_set();
    known_clear_enable_at_open = enable_known_clear();
    foreach (states[i]) begin
      states[i].performed = 0;
      states[i].offset    = 0;
    end
    merge_states();
  endfunction

  // At the first response sample the write has been performed, unless it
  // was refused.
  local function void close_write();
    bxb_tb_irq_state_t kept[$];
    bit okay = (vif.bresp == AXI_OKAY);
    bit                irq_register = write_address[11:0] == REG_IRQ_STATUS[11:0] ||
                                      write_address[11:0] == REG_IRQ_ENABLE[11:0];
    int pinned = -1;
    response_seen = 1;

    foreach (states[i]) if (states[i].performed == okay || !irq_register) kept.push_back(states[i]);
    if (kept.size() == 0) begin
      fail($sformatf(
           "%s write to %h leaves no allowed state", okay ? "performed" : "refused", write_address
           ));
      kept.push_back(states[0]);
    end
    states = kept;

    if (okay && irq_register) place_write();
    foreach (states[i]) begin
      states[i].performed = 1;
      states[i].offset    = 0;
    end
    merge_states();
    if (!okay) return;

    case (write_address[11:0])
      REG_IRQ_STATUS[11:0]: begin
        for (int b = 0; b < 2; b++) if (write_data[b] && known_set_at_open[b]) clears[b]++;
      end
      REG_IRQ_ENABLE[11:0]: begin
        enable_writes[write_data[1:0]]++;
        for (int b = 0; b < 2; b++) begin
          if (write_data[b] && known_set_at_open[b] && known_clear_enable_at_open[b])
            unmasked_while_set[b]++;
        end
      end
      REG_IRQ_COUNT[11:0]: begin
        count_setting = 32'(write_data[7:0]);
        setting_edge(pending != 0 && pending >= ((count_setting == 0) ? 1 : count_setting), 0);
      end
      REG_IRQ_TIMER[11:0]: begin
        timer_setting = 32'(write_data[23:0]);
        setting_edge(timer_on && timer_setting != 0 && sample - 1 - timer_start >= timer_setting, 1);
      end
      default: ;
    endcase
  endfunction

  // A setting write is performed at the edge before its first response
  // sample. A count or timer already reached at that edge sets CPL there.
  local function void setting_edge(bit reached, bit by_timer);
    if (!reached) return;
    foreach (states[i]) states[i].status |= BIT_CPL;
    merge_states();
    if (by_timer) timer_events++;
    else count_events++;
    pending  = 0;
    timer_on = 0;
  endfunction

  // A write whose edge irq showed fixes the offset of the write edge. A
  // write that irq left open is placed at the offset learned so far, which
  // decides the races of a W1C with a setting event.
  local function void place_write();
    int                offset = int'(states[0].offset);
    bit                one_offset = 1;
    bxb_tb_irq_state_t kept                            [$];
    foreach (states[i]) if (int'(states[i].offset) != offset) one_offset = 0;
    if (one_offset) begin
      offset_pins[offset]++;
      if (perform_offset < 0) perform_offset = offset;
      else if (perform_offset != offset) begin
        $display(
            "irq: a write edge at offset %0d after one at offset %0d, offsets no longer assumed",
            offset, perform_offset);
        perform_offset = -2;
      end
    end else if (perform_offset >= 0) begin
      foreach (states[i]) if (int'(states[i].offset) == perform_offset) kept.push_back(states[i]);
      if (kept.size() > 0) begin
        states = kept;
        offset = perform_offset;
        one_offset = 1;
        offset_assumed++;
      end
    end
    if (write_address[11:0] != REG_IRQ_STATUS[11:0]) return;
    foreach (race_offset[i]) begin
      if ((race_bits[i] & write_data[1:0]) == 0) continue;
      if (one_offset && race_offset[i] == offset) races_same_edge++;
      else races_other_edge++;
    end
  endfunction

  // ==========================================================================
  // Coalescing
  // ==========================================================================
  // A response seen in sample n is counted at the edge that ends sample
  // n + latency. The timer event falls IRQ_TIMER edges after the edge that
  // counted the first completion, and a completion counted at the edge of an
  // event is signalled by that event. A failed record write sets ERR at the
  // edge that would have counted it.
  local function void coalesce();
    int unsigned arrived = 0;
    bit          expired;
    while (ok_seen < env.mem.cpl_ok_time.size()) begin
      ok_arrival.push_back(sample);
      ok_seen++;
    end
    while (err_seen < env.mem.cpl_err_time.size()) begin
      err_arrival.push_back(sample);
      err_seen++;
    end
    while (ok_arrival.size() > 0 && ok_arrival[0] + latency <= sample) begin
      void'(ok_arrival.pop_front());
      arrived++;
    end
    set_next     = '0;
    set_by_timer = 0;
    while (err_arrival.size() > 0 && err_arrival[0] + latency <= sample) begin
      void'(err_arrival.pop_front());
      set_next |= BIT_ERR;
      err_events++;
    end
    expired = timer_on && timer_setting != 0 && sample - timer_start >= timer_setting;
    if (arrived > 0 && pending == 0 && !timer_on) begin
      timer_on    = 1;
      timer_start = sample;
    end
    pending += arrived;
    if (pending != 0 && pending >= ((count_setting == 0) ? 1 : count_setting)) begin
      set_next |= BIT_CPL;
      count_events++;
    end else if (expired) begin
      set_next |= BIT_CPL;
      set_by_timer = 1;
      timer_events++;
    end
    if (set_next[0]) begin
      pending  = 0;
      timer_on = 0;
    end
  endfunction
endclass
