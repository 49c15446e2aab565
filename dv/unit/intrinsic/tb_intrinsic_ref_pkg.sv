// ============================================================================
// tb_intrinsic_ref_pkg.sv : reference intrinsic list and channel metric
// ============================================================================

package tb_intrinsic_ref_pkg;
  import bxb_pkg::*;

  typedef struct {
    int unsigned sym;
    int unsigned ldr;
  } ref_entry_t;

  typedef logic [BITS_MAX-1:0][LDR_W-1:0] mags_t;

  function automatic int unsigned field_m(input field_e field);
    case (field)
      GF16:    return 4;
      GF64:    return 6;
      default: return 8;
    endcase
  endfunction

  // Exact metric: sum of the magnitudes of the bits where sym and hard differ
  function automatic int unsigned channel_metric(input int unsigned m, input int unsigned sym,
                                                 input sym_t hard, input mags_t mag);
    int unsigned sum;
    sum = 0;
    for (int unsigned b = 0; b < m; b++) begin
      if (sym[b] != hard[b]) begin
        sum += int'(mag[b]);
      end
    end
    return sum;
  endfunction

  // Every flip set of the m sorted positions, ordered by (sum, size, W),
  // the first nm kept
  function automatic void intrinsic_list(input int unsigned m, input int unsigned nm,
                                         input sym_t hard, input mags_t mag,
                                         output ref_entry_t list[$]);
    int unsigned order    [8];
    int unsigned set_key  [$];
    int unsigned set_sym  [$];
    int unsigned set_sum  [$];
    int unsigned position;
    int unsigned sum;
    int unsigned size;
    int unsigned sym;
    int unsigned swap;

    // Bits by (magnitude, index)
    for (int unsigned b = 0; b < m; b++) begin
      order[b] = b;
    end
    for (int unsigned a = 1; a < m; a++) begin
      for (int unsigned b = a; b > 0; b--) begin
        if (mag[order[b]] < mag[order[b-1]]) begin
          swap       = order[b];
          order[b]   = order[b-1];
          order[b-1] = swap;
        end
      end
    end

    for (int unsigned set = 0; set < (1 << m); set++) begin
      sum  = 0;
      size = 0;
      sym  = int'(hard);
      for (int unsigned t = 0; t < m; t++) begin
        if (set[t]) begin
          sum += int'(mag[order[t]]);
          size++;
          sym ^= (1 << order[t]);
        end
      end
      // Insertion by key (sum, size, W) with W the set itself
      position = set_key.size();
      while (position > 0 && set_key[position-1] > ((sum << 12) | (size << 8) | set)) begin
        position--;
      end
      set_key.insert(position, (sum << 12) | (size << 8) | set);
      set_sym.insert(position, sym);
      set_sum.insert(position, sum);
    end

    list.delete();
    for (int unsigned k = 0; k < nm; k++) begin
      list.push_back('{sym: set_sym[k], ldr: (set_sum[k] > 31) ? 31 : set_sum[k]});
    end
  endfunction

  // Forced record of a shortened symbol
  function automatic chan_t forced_chan();
    chan_t chan;
    chan.forced = 1'b1;
    chan.hard   = '0;
    for (int b = 0; b < BITS_MAX; b++) begin
      chan.mag[b] = 5'd31;
    end
    return chan;
  endfunction

endpackage
