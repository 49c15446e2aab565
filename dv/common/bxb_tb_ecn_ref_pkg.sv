// ============================================================================
// bxb_tb_ecn_ref_pkg.sv : elementary step and decision reference
// ============================================================================

package bxb_tb_ecn_ref_pkg;
  import bxb_pkg::*;

  typedef entry_t msg_t[$];

  function automatic int unsigned field_q(input field_e field);
    case (field)
      GF16:    return 16;
      GF64:    return 64;
      default: return 256;
    endcase
  endfunction

  // Lq(m) in LDR units of 0.5, rounded half up
  function automatic int unsigned log_units(input int unsigned m);
    return int'($floor(2.0 * $ln(real'(m)) + 0.5));
  endfunction

  function automatic int unsigned gamma(input msg_t m, input int unsigned q,
                                        input int unsigned offset);
    int unsigned value;
    int unsigned distance;
    if (m.size() == 0) begin
      return 0;
    end
    if (m.size() >= q) begin
      return 31;
    end
    distance = log_units(q - m.size());
    value = 32'(m[m.size()-1].ldr) + ((distance > offset) ? distance - offset : 0);
    return (value > 31) ? 31 : value;
  endfunction

  // min(31, last LDR + offset_mm) in min-max mode
  function automatic int unsigned gamma_mm(input msg_t m, input int unsigned q,
                                           input int unsigned offset_mm);
    int unsigned value;
    if (m.size() == 0) begin
      return 0;
    end
    if (m.size() >= q) begin
      return 31;
    end
    value = 32'(m[m.size()-1].ldr) + offset_mm;
    return (value > 31) ? 31 : value;
  endfunction

  function automatic int unsigned gamma_of(input msg_t m, input int unsigned q,
                                           input int unsigned offset, input bit minmax);
    return minmax ? gamma_mm(m, q, offset) : gamma(m, q, offset);
  endfunction

  // Value of a pair: the sum, or the larger LDR in min-max mode
  function automatic int unsigned pair_value(input ldr_t a, input ldr_t b, input bit minmax);
    if (minmax) begin
      return (a > b) ? 32'(a) : 32'(b);
    end
    return 32'(a) + 32'(b);
  endfunction

  // Pairs in ascending (value, i, j), at most nm + 4 of them, first of each
  // symbol kept, stop at nm kept
  function automatic msg_t ecn(input msg_t a, input msg_t b, input int unsigned nm,
                               input bit minmax = 1'b0);
    longint unsigned keys  [  $];
    msg_t            out;
    bit              seen  [256];
    int unsigned     limit;
    int unsigned     value;
    foreach (a[i]) begin
      foreach (b[j]) begin
        value = pair_value(a[i].ldr, b[j].ldr, minmax);
        keys.push_back((longint'(value) << 16) | (longint'(i) << 8) | longint'(j));
      end
    end
    keys.sort();
    limit = (keys.size() < nm + 4) ? keys.size() : nm + 4;
    for (int unsigned k = 0; k < limit; k++) begin
      int unsigned i;
      int unsigned j;
      sym_t        sym;
      i     = 32'((keys[k] >> 8) & 8'hff);
      j     = 32'(keys[k] & 8'hff);
      value = 32'(keys[k] >> 16);
      sym   = a[i].sym ^ b[j].sym;
      if (!seen[sym]) begin
        seen[sym] = 1'b1;
        out.push_back('{sym: sym, ldr: ldr_t'((value > 31) ? 31 : value)});
        if (out.size() == nm) begin
          break;
        end
      end
    end
    return out;
  endfunction

  // Smallest (U'[y] + V'[y], y) over the symbols of either message
  function automatic sym_t decide(input msg_t u, input msg_t v, input int unsigned q,
                                  input int unsigned offset, input bit minmax = 1'b0);
    int          u_val      [256];
    int          v_val      [256];
    bit          any        [256];
    int unsigned gu;
    int unsigned gv;
    int unsigned best_total;
    sym_t        best_sym;
    gu = gamma_of(u, q, offset, minmax);
    gv = gamma_of(v, q, offset, minmax);
    for (int y = 0; y < 256; y++) begin
      u_val[y] = gu;
      v_val[y] = gv;
      any[y]   = 1'b0;
    end
    foreach (u[k]) begin
      u_val[u[k].sym] = 32'(u[k].ldr);
      any[u[k].sym]   = 1'b1;
    end
    foreach (v[k]) begin
      v_val[v[k].sym] = 32'(v[k].ldr);
      any[v[k].sym]   = 1'b1;
    end
    best_total = 1000;
    best_sym   = 0;
    for (int y = 0; y < 256; y++) begin
      if (any[y] && (u_val[y] + v_val[y] < best_total)) begin
        best_total = u_val[y] + v_val[y];
        best_sym   = sym_t'(y);
      end
    end
    return best_sym;
  endfunction

endpackage
