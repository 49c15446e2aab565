// ============================================================================
// tb_enc_pkg.sv : codes and frames of the encoder unit test
// ============================================================================

// Members are read and written through handles in tb_enc
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
// One package holds the classes of the vectors
/* verilator lint_off DECLFILENAME */
package tb_enc_pkg;
  import bxb_pkg::*;
  import bxb_tb_code_pkg::*;

  // Frame kinds of the vector file
  localparam int unsigned KIND_NORMAL = 0;
  localparam int unsigned KIND_READ_ERROR = 1;
  localparam int unsigned KIND_WRITE_ERROR = 2;
  localparam int unsigned KIND_ABORT = 3;
  localparam int unsigned KIND_RATE = 4;
  localparam int unsigned KIND_ABORT_ENCODING = 5;

  // ==========================================================================
  // Code with its solve constants
  // ==========================================================================
  class enc_code extends vector_code;
    enc_solve_t parity;

    function new();
      encodable = 1'b1;
    endfunction

    function void read(vector_file file);
      super.read(file);
      parity.c     = sym_t'(file.next());
      parity.kappa = sym_t'(file.next());
      parity.beta  = sym_t'(file.next());
      parity.tau   = SHIFT_W'(file.next());
      parity.delta = SHIFT_W'(file.next());
      parity.len   = ENC_LEN_W'(file.next());
    endfunction

    // Encodable flag and solve constants by the rules of the interface
    // specification, section 5.5, apart from the model
    function bit spec_solve(output enc_solve_t constants);
      int unsigned kb;
      int unsigned upper     [16];
      int unsigned lower     [16];
      int unsigned weight    [16];
      int unsigned term_shift[ $];
      int unsigned term_coef [ $];
      int unsigned low;
      int unsigned high;
      int unsigned step;
      int unsigned length;
      int unsigned power;
      bit          ok;
      kb    = nb - mb;
      ok    = 1'b1;
      constants = '0;
      foreach (upper[t]) begin
        upper[t] = 0;
        lower[t] = 0;
      end

      // dual diagonal
      for (int b = 0; b < blocks; b++) begin
        if (col[b] > kb) begin
          if (shift[b] != 0) ok = 1'b0;
          if (row[b] == col[b] - kb - 1) upper[col[b]-kb] = h[b];
          else if (row[b] == col[b] - kb) lower[col[b]-kb] = h[b];
          else ok = 1'b0;
        end
      end
      for (int unsigned t = 1; t < mb; t++) if (upper[t] == 0 || lower[t] == 0) ok = 1'b0;
      if (!ok) return 1'b0;

      // first-parity circulant, terms of equal shift merged
      weight[0] = 1;
      for (int unsigned t = 1; t < mb; t++)
      weight[t] = gf_div(gf_mul(weight[t-1], upper[t]), lower[t]);
      for (int b = 0; b < blocks; b++) begin
        int found;
        if (col[b] != kb) continue;
        found = -1;
        foreach (term_shift[k]) if (term_shift[k] == shift[b]) found = k;
        if (found < 0) begin
          term_shift.push_back(shift[b]);
          term_coef.push_back(gf_mul(weight[row[b]], h[b]));
        end else begin
          term_coef[found] ^= gf_mul(weight[row[b]], h[b]);
        end
      end
      for (int k = term_shift.size() - 1; k >= 0; k--) begin
        if (term_coef[k] == 0) begin
          term_shift.delete(k);
          term_coef.delete(k);
        end
      end

      case (term_shift.size())
        1: begin
          constants.beta  = sym_t'(gf_inv(term_coef[0]));
          constants.tau   = SHIFT_W'(term_shift[0]);
          constants.len   = ENC_LEN_W'(1);
          constants.kappa = sym_t'(1);
          return 1'b1;
        end
        2: begin
          low             = (term_shift[0] < term_shift[1]) ? 0 : 1;
          high            = 1 - low;
          constants.c     = sym_t'(gf_div(term_coef[high], term_coef[low]));
          constants.beta  = sym_t'(gf_inv(term_coef[low]));
          constants.tau   = SHIFT_W'(term_shift[low]);
          step            = term_shift[high] - term_shift[low];
          constants.delta = SHIFT_W'(step);
          length          = 1;
          while ((length * step) % z != 0) length++;
          constants.len = ENC_LEN_W'(length);
          power         = 1;
          for (int unsigned i = 0; i < length; i++) power = gf_mul(power, constants.c);
          if (power == 1) return 1'b0;
          constants.kappa = sym_t'(gf_inv(1 ^ power));
          return 1'b1;
        end
        default: return 1'b0;
      endcase
    endfunction
  endclass

  // ==========================================================================
  // One encode job
  // ==========================================================================
  class enc_frame;
    int unsigned       id;
    int unsigned       code_index;
    enc_code           code;
    int unsigned       kind;
    int unsigned       argument;
    logic        [7:0] info          [];
    logic        [7:0] expected      [];

    // runtime
    int unsigned       seq;
    bit                aborted;
    int unsigned       beats_written;
    int unsigned       mismatches;

    function void read(vector_file file, enc_code codes[$]);
      code_index = file.next();
      kind       = file.next();
      argument   = file.next();
      code       = codes[code_index];
      info       = new[code.k()];
      expected   = new[code.n()];
      foreach (info[i]) info[i] = 8'(file.next());
      foreach (expected[i]) expected[i] = 8'(file.next());
    endfunction

    // The same job under another id, so at other addresses
    function enc_frame copy(int unsigned new_id);
      enc_frame other = new();
      other.id         = new_id;
      other.code_index = code_index;
      other.code       = code;
      other.kind       = kind;
      other.argument   = argument;
      other.info       = info;
      other.expected   = expected;
      return other;
    endfunction

    function bit writes();
      return kind != KIND_READ_ERROR && kind != KIND_ABORT && kind != KIND_ABORT_ENCODING;
    endfunction

    function status_e status();
      case (kind)
        KIND_NORMAL, KIND_RATE:            return ST_OK;
        KIND_READ_ERROR, KIND_WRITE_ERROR: return ST_BUS_ERR;
        default:                           return ST_ABORTED;
      endcase
    endfunction

    // Table entry and slot of the frame's code; the slot alternates so that
    // both slots of an entry are read
    function logic [CODE_W-1:0] entry();
      return CODE_W'(code_index % 16);
    endfunction

    function logic table_slot();
      return 1'((code_index / 16) ^ (code_index % 2));
    endfunction

    function string name();
      return $sformatf("frame %0d (code %0d, kind %0d, seq %0d)", id, code_index, kind, seq);
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
