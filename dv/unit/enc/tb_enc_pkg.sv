// ============================================================================
// tb_enc_pkg.sv : codes and frames of the encoder unit test
// ============================================================================

// Members are read and written through handles in tb_enc
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
// One package holds the reader and the classes of the vectors
/* verilator lint_off DECLFILENAME */
package tb_enc_pkg;
  import bxb_pkg::*;

  localparam int unsigned VECTOR_VERSION = 1;

  // Frame kinds of the vector file
  localparam int unsigned KIND_NORMAL = 0;
  localparam int unsigned KIND_READ_ERROR = 1;
  localparam int unsigned KIND_WRITE_ERROR = 2;
  localparam int unsigned KIND_ABORT = 3;
  localparam int unsigned KIND_RATE = 4;
  localparam int unsigned KIND_ABORT_ENCODING = 5;

  // ==========================================================================
  // Token reader
  // ==========================================================================
  class vector_file;
    int fd;
    bit broken;

    function new(string path);
      fd     = $fopen(path, "r");
      broken = (fd == 0);
    endfunction

    function int unsigned next();
      int unsigned value;
      value = 0;
      if (broken) return 0;
      if ($fscanf(fd, "%h", value) != 1) broken = 1'b1;
      return value;
    endfunction
  endclass

  // ==========================================================================
  // Code, its table fields and its solve constants
  // ==========================================================================
  class enc_code;
    int unsigned index;
    int unsigned q;
    int unsigned z;
    int unsigned mb;
    int unsigned nb;
    int unsigned blocks;
    int unsigned row      [];
    int unsigned col      [];
    int unsigned shift    [];
    int unsigned h        [];
    int unsigned slot     [];
    int unsigned dv       [];
    int unsigned edge_base[];
    enc_solve_t  parity;

    function void read(vector_file file);
      index  = file.next();
      q      = file.next();
      z      = file.next();
      mb     = file.next();
      nb     = file.next();
      blocks = file.next();
      row    = new[blocks];
      col    = new[blocks];
      shift  = new[blocks];
      h      = new[blocks];
      slot   = new[blocks];
      for (int b = 0; b < blocks; b++) begin
        row[b]   = file.next();
        col[b]   = file.next();
        shift[b] = file.next();
        h[b]     = file.next();
      end
      parity.c     = sym_t'(file.next());
      parity.kappa = sym_t'(file.next());
      parity.beta  = sym_t'(file.next());
      parity.tau   = SHIFT_W'(file.next());
      parity.delta = SHIFT_W'(file.next());
      parity.len   = ENC_LEN_W'(file.next());
      derive();
    endfunction

    // Column weight, edge slot and edge base of interface section 5.4
    function void derive();
      int unsigned base;
      dv        = new[nb];
      edge_base = new[nb];
      foreach (dv[j]) dv[j] = 0;
      for (int b = 0; b < blocks; b++) begin
        slot[b] = dv[col[b]];
        dv[col[b]]++;
      end
      base = 0;
      for (int j = 0; j < nb; j++) begin
        edge_base[j] = base;
        base += (z / 16) * dv[j];
      end
    endfunction

    function int unsigned n();
      return nb * z;
    endfunction

    function int unsigned k();
      return (nb - mb) * z;
    endfunction

    function code_info_t info();
      code_info_t value;
      value           = '0;
      value.valid     = 1'b1;
      value.encodable = 1'b1;
      case (q)
        16:      value.field = GF16;
        64:      value.field = GF64;
        default: value.field = GF256;
      endcase
      value.zsel = zsel_e'(z / 16 - 1);
      value.mb   = (ROW_W + 1)'(mb);
      value.nb   = (COL_W + 1)'(nb);
      return value;
    endfunction

    function row_info_t row_info(int unsigned r);
      row_info_t   value;
      int unsigned p;
      value = '0;
      p     = 0;
      for (int b = 0; b < blocks; b++) begin
        if (row[b] != r) continue;
        value.dc                = DC_W'(p + 1);
        value.port[p].col       = COL_W'(col[b]);
        value.port[p].shift     = SHIFT_W'(shift[b]);
        value.port[p].h         = sym_t'(h[b]);
        value.port[p].dv        = 2'(dv[col[b]]);
        value.port[p].slot      = 2'(slot[b]);
        value.port[p].edge_base = SYMIDX_W'(edge_base[col[b]]);
        value.port[p].node_base = SYMIDX_W'(col[b] * z / 16);
        p++;
      end
      return value;
    endfunction

    // Multiplication in the polynomial basis, from the field definition
    function int unsigned gf_mul(int unsigned a, int unsigned b);
      int unsigned poly;
      int unsigned product;
      case (q)
        16:      poly = 'h13;
        64:      poly = 'h43;
        default: poly = 'h11d;
      endcase
      product = 0;
      for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
        if (b[bit_index]) product ^= a;
        a = a << 1;
        if ((a & q) != 0) a ^= poly;
      end
      return product;
    endfunction

    // Number of unsatisfied checks of a word
    function int unsigned syndrome_weight(byte unsigned word[]);
      int unsigned synd[];
      int unsigned weight;
      synd = new[mb * z];
      foreach (synd[i]) synd[i] = 0;
      for (int b = 0; b < blocks; b++) begin
        for (int unsigned t = 0; t < z; t++) begin
          synd[row[b]*z+t] ^= gf_mul(h[b], 32'(word[col[b]*z+(t+shift[b])%z]));
        end
      end
      weight = 0;
      foreach (synd[i]) if (synd[i] != 0) weight++;
      return weight;
    endfunction
  endclass

  // ==========================================================================
  // One encode job
  // ==========================================================================
  class enc_frame;
    int unsigned  id;
    int unsigned  code_index;
    enc_code      code;
    int unsigned  kind;
    int unsigned  argument;
    byte unsigned info          [];
    byte unsigned expected      [];

    // runtime
    int unsigned  seq;
    bit           aborted;
    int unsigned  beats_written;
    int unsigned  mismatches;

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
