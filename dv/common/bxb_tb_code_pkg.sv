// ============================================================================
// bxb_tb_code_pkg.sv : vector reader and code of the unit tests
// ============================================================================

// One package holds the reader and the code class
/* verilator lint_off DECLFILENAME */
package bxb_tb_code_pkg;
  import bxb_pkg::*;

  localparam int unsigned PORT_COUNT = CFG_DEFAULT.ports;
  localparam int unsigned VECTOR_VERSION = 1;

  // ==========================================================================
  // Token reader
  // ==========================================================================
  class vector_file;
    int    fd;
    string path;
    bit    broken;

    function new(string file_path);
      path   = file_path;
      fd     = $fopen(file_path, "r");
      broken = (fd == 0);
    endfunction

    function int unsigned next();
      int unsigned value;
      int          got;
      value = 0;
      if (broken) return 0;
      got = $fscanf(fd, "%h", value);
      if (got != 1) begin
        broken = 1'b1;
        return 0;
      end
      return value;
    endfunction

    // Format version, code count and frame count; 0 on a wrong version
    function bit read_header(output int unsigned code_count, output int unsigned frame_count);
      int unsigned version;
      version     = next();
      code_count  = next();
      frame_count = next();
      return !broken && version == VECTOR_VERSION;
    endfunction
  endclass

  // ==========================================================================
  // Code and its derived table fields
  // ==========================================================================
  class vector_code;
    int unsigned index;
    int unsigned q;
    int unsigned m;
    int unsigned z;
    int unsigned mb;
    int unsigned nb;
    int unsigned blocks;
    bit          encodable;
    int unsigned row       [];
    int unsigned col       [];
    int unsigned shift     [];
    int unsigned h         [];
    int unsigned slot      [];
    int unsigned dv        [];
    int unsigned edge_base [];

    function new();
      encodable = 1'b0;
    endfunction

    virtual function void read(vector_file file);
      index  = file.next();
      q      = file.next();
      z      = file.next();
      mb     = file.next();
      nb     = file.next();
      blocks = file.next();
      m      = $clog2(q);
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
      derive();
    endfunction

    // A code file of dv/tests/cases, in decimal; 0 when it cannot be read
    function bit read_code_file(string file_path);
      int fd;
      int got;
      fd = $fopen(file_path, "r");
      if (fd == 0) return 1'b0;
      got   = $fscanf(fd, "%d %d %d %d %d", q, z, mb, nb, blocks);
      index = 0;
      m     = $clog2(q);
      row   = new[blocks];
      col   = new[blocks];
      shift = new[blocks];
      h     = new[blocks];
      slot  = new[blocks];
      for (int b = 0; b < blocks && got == 5; b++) begin
        if ($fscanf(fd, "%d %d %d %d", row[b], col[b], shift[b], h[b]) != 4) got = 0;
      end
      $fclose(fd);
      if (got != 5) return 1'b0;
      derive();
      return 1'b1;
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

    function field_e field();
      case (q)
        16:      return GF16;
        64:      return GF64;
        default: return GF256;
      endcase
    endfunction

    function code_info_t info();
      code_info_t value;
      value           = '0;
      value.valid     = 1'b1;
      value.encodable = encodable;
      value.field     = field();
      value.zsel      = zsel_e'(z / 16 - 1);
      value.mb        = (ROW_W + 1)'(mb);
      value.nb        = (COL_W + 1)'(nb);
      return value;
    endfunction

    // Block index of port p of row r, -1 past the row weight
    function int block_of(int unsigned r, int unsigned p);
      int unsigned seen;
      seen = 0;
      for (int b = 0; b < blocks; b++) begin
        if (row[b] == r) begin
          if (seen == p) return b;
          seen++;
        end
      end
      return -1;
    endfunction

    function row_info_t row_info(int unsigned r);
      row_info_t value;
      int        b;
      value = '0;
      for (int unsigned p = 0; p < PORT_COUNT; p++) begin
        b = block_of(r, p);
        if (b < 0) break;
        value.dc                = DC_W'(p + 1);
        value.port[p].col       = COL_W'(col[b]);
        value.port[p].shift     = SHIFT_W'(shift[b]);
        value.port[p].h         = sym_t'(h[b]);
        value.port[p].dv        = 2'(dv[col[b]]);
        value.port[p].slot      = 2'(slot[b]);
        value.port[p].edge_base = SYMIDX_W'(edge_base[col[b]]);
        value.port[p].node_base = SYMIDX_W'(col[b] * z / 16);
      end
      return value;
    endfunction

    // Multiplication in the polynomial basis, written from the field definition
    function int unsigned gf_mul(int unsigned a, int unsigned b);
      int unsigned poly;
      int unsigned product;
      int unsigned x;
      case (q)
        16:      poly = 'h13;
        64:      poly = 'h43;
        default: poly = 'h11d;
      endcase
      product = 0;
      x       = a;
      for (int unsigned bit_index = 0; bit_index < m; bit_index++) begin
        if (b[bit_index]) product ^= x;
        x = x << 1;
        if ((x & q) != 0) x ^= poly;
      end
      return product;
    endfunction

    // Inverse by powering, a^(q-2)
    function int unsigned gf_inv(int unsigned a);
      int unsigned value;
      value = 1;
      for (int unsigned i = 0; i < q - 2; i++) value = gf_mul(value, a);
      return value;
    endfunction

    function int unsigned gf_div(int unsigned a, int unsigned b);
      return gf_mul(a, gf_inv(b));
    endfunction

    // Number of nonzero syndromes of a word
    function int unsigned syndrome_weight(input logic [7:0] word[]);
      int unsigned synd[];
      int unsigned weight;
      synd = new[mb * z];
      foreach (synd[i]) synd[i] = 0;
      for (int b = 0; b < blocks; b++) begin
        for (int unsigned t = 0; t < z; t++) begin
          synd[row[b]*z+t] ^= gf_mul(h[b], int'(word[col[b]*z+(t+shift[b])%z]));
        end
      end
      weight = 0;
      foreach (synd[i]) if (synd[i] != 0) weight++;
      return weight;
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
