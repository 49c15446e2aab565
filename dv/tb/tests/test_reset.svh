// ============================================================================
// test_reset.svh : reset in mid-traffic, access right after it
// ============================================================================

// Reset values of every register of the map, offset table excluded
typedef struct {
  bit [31:0] address;
  bit [31:0] value;
} bxb_tb_reg_reset_t;

// The port rules while reset is asserted and in its release cycle are
// checked every cycle in tb_top; this test makes the traffic around them.
class test_reset extends bxb_tb_test;
  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  task check_reset_values();
    bxb_tb_reg_reset_t values[$] = '{
        '{REG_ID, ID_EXPECTED},
        '{REG_VERSION, VERSION_EXPECTED},
        '{REG_CTRL, 0},
        '{REG_STATUS, 32'h6},
        '{'h020, 0},
        '{'h024, 0},
        '{'h028, 0},
        '{'h02c, 0},
        '{'h030, 0},
        '{'h040, 0},
        '{'h044, 0},
        '{'h048, 0},
        '{'h04c, 0},
        '{'h050, 0},
        '{REG_CQ_BASE_LO, 0},
        '{REG_CQ_BASE_HI, 0},
        '{REG_CQ_SIZE, 0},
        '{REG_CQ_PROD, 0},
        '{REG_CQ_CONS, 0},
        '{REG_IRQ_STATUS, 0},
        '{REG_IRQ_ENABLE, 0},
        '{REG_IRQ_COUNT, 1},
        '{REG_IRQ_TIMER, 0},
        '{REG_ABORT, 0},
        '{REG_CT_SEL, 0},
        '{REG_CT_COMMIT, 0},
        '{REG_CT_ACTIVE, 0},
        '{REG_CT_VALID, 0},
        '{REG_CT_ENCODABLE, 0},
        '{REG_CT_BUSY, 0},
        '{'h0c0, 0},
        '{'h0c4, 0},
        '{'h0c8, 0},
        '{'h0cc, 0},
        '{'h0d0, 0},
        '{'h0d4, 0}
    };
    foreach (values[i]) env.host.expect_read(values[i].address, values[i].value);
  endtask

  // Accesses that start in the first cycle after the release cycle
  task first_access();
    bit [31:0] data;
    bit [ 1:0] resp;
    @(posedge env.vif.clk);
    #1;
    env.host.read(REG_ID, data, resp);
    check(resp == AXI_OKAY && data == 32'h4e42_4c44, $sformatf(
          "first read after reset: resp %0d data %h", resp, data));
  endtask

  task first_write();
    bit [1:0] resp;
    @(posedge env.vif.clk);
    #1;
    env.host.write(REG_IRQ_TIMER, 32'h77, resp);
    check(resp == AXI_OKAY, $sformatf("first write after reset answered %0d", resp));
    env.host.expect_read(REG_IRQ_TIMER, 32'h77);
  endtask

  task traffic(int unsigned count);
    bxb_tb_job list[$];
    for (int unsigned i = 0; i < count; i++) begin
      list.push_back(env.make_job(
                     env.rng.range(0, env.vectors.vecs.size() - 1), env.rng.range(0, 1), 0));
    end
    foreach (list[i]) env.submit(list[i]);
  endtask

  virtual task run();
    bxb_tb_job list[$];
    bit [1:0] resp;

    // reset in the middle of decoding and DMA traffic
    env.setup();
    env.program_code(0, 0);
    traffic(6);
    env.wait_cycles(env.rng.range(1500, 6000));
    check(env.sb.frames_started > 0 || env.sb.records > 0, "no decoding before the reset");
    if (env.sb.frames_started > 0 || env.sb.records > 0) plan_hit[COV_RESET_DECODE] = 1'b1;
    env.reset_device(env.rng.range(1, 5));
    first_access();
    check_reset_values();

    // reset while a register write is in flight, write in the first cycle
    fork
      env.host.write(REG_IRQ_TIMER, 32'h55, resp);
      begin
        env.wait_cycles(1);
        env.reset_device(2);
      end
    join
    first_write();
    env.reset_device(3);

    // the block decodes again after a new setup
    env.setup();
    env.program_code(0, 0);
    traffic(3);
    env.wait_all();
    env.check_quiet();
  endtask
endclass
