// ============================================================================
// bxb_tb_enc_watch.svh : encoder port events by job
// ============================================================================

// Filled by bxb_tb_enc_mon, bound into bxb_enc. Offers, takes and results
// are kept by sequence number, commands and the last information beat by
// buffer address, all in testbench cycles of the falling-edge sample.
class bxb_tb_enc_watch;
  longint unsigned offer_cycle   [int unsigned];
  longint unsigned take_cycle    [int unsigned];
  longint unsigned result_cycle  [int unsigned];
  longint unsigned abort_cycle   [int unsigned];
  longint unsigned read_cycle    [longint unsigned];
  longint unsigned read_end_cycle[longint unsigned];
  longint unsigned write_cycle   [longint unsigned];
  longint unsigned reads_open    [$];
  bit              offered;

  // cycle in which the job table compares the last ABORT write, and the
  // takes seen in such a cycle
  longint unsigned compare_cycle;
  int unsigned     takes_at_compare;
  int unsigned     takes;

  // A sequence number is reused every 256 jobs, so its entries are dropped
  // once the test has read them
  function void forget(int unsigned seq);
    offer_cycle.delete(seq);
    take_cycle.delete(seq);
    result_cycle.delete(seq);
    abort_cycle.delete(seq);
  endfunction

  function void job_offered(int unsigned seq, longint unsigned cycle);
    if (!offered) offer_cycle[seq] = cycle;
    offered = 1;
  endfunction

  function void job_taken(int unsigned seq, longint unsigned cycle);
    take_cycle[seq] = cycle;
    offered = 0;
    takes++;
    if (cycle == compare_cycle) takes_at_compare++;
  endfunction

  function void read_command(longint unsigned address, longint unsigned cycle);
    read_cycle[address] = cycle;
    reads_open.push_back(address);
  endfunction

  function void read_end(longint unsigned cycle);
    if (reads_open.size() > 0) read_end_cycle[reads_open.pop_front()] = cycle;
  endfunction

  function void write_command(longint unsigned address, longint unsigned cycle);
    if (!write_cycle.exists(address)) write_cycle[address] = cycle;
  endfunction

  function void device_reset();
    reads_open.delete();
    offered = 0;
  endfunction
endclass
