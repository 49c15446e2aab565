// ============================================================================
// bxb_tb_code.svh : code definitions, GF arithmetic, syndrome and CRC
// ============================================================================

// ============================================================================
// Field arithmetic
// ============================================================================

// Shift-and-add multiply against the primitive polynomial, kept apart from
// the log tables of the design so that the syndrome check is independent.
function automatic int unsigned gf_poly(int unsigned q);
  case (q)
    16:      return 'h13;
    64:      return 'h43;
    default: return 'h11d;
  endcase
endfunction

function automatic int unsigned gf_bits(int unsigned q);
  case (q)
    16:      return 4;
    64:      return 6;
    default: return 8;
  endcase
endfunction

function automatic int unsigned gf_mul(int unsigned q, int unsigned a, int unsigned b);
  int unsigned product = 0;
  int unsigned poly = gf_poly(q);
  for (int unsigned bit_index = 0; bit_index < gf_bits(q); bit_index++) begin
    if (b[bit_index]) product ^= a;
    a <<= 1;
    if ((a & q) != 0) a ^= poly;
  end
  return product;
endfunction

// ============================================================================
// CRC-32, Ethernet polynomial, reflected
// ============================================================================
function automatic bit [31:0] crc32_update(bit [31:0] crc, byte unsigned data);
  crc ^= 32'(data);
  for (int bit_index = 0; bit_index < 8; bit_index++) begin
    crc = crc[0] ? ((crc >> 1) ^ 32'hedb8_8320) : (crc >> 1);
  end
  return crc;
endfunction

// ============================================================================
// Code definition
// ============================================================================
class bxb_tb_code;
  int unsigned index;
  string       name;
  bit          encodable;
  int unsigned q;
  int unsigned z;
  int unsigned mb;
  int unsigned nb;
  int unsigned block_row[$];
  int unsigned block_col[$];
  int unsigned block_shift[$];
  int unsigned block_h[$];

  function int unsigned bits();
    return gf_bits(q);
  endfunction

  function int unsigned n();
    return nb * z;
  endfunction

  function int unsigned k();
    return (nb - mb) * z;
  endfunction

  function int unsigned blocks();
    return block_row.size();
  endfunction

  function int unsigned field_code();
    case (q)
      16:      return 0;
      64:      return 1;
      default: return 2;
    endcase
  endfunction

  function int unsigned row_weight(int unsigned row);
    int unsigned weight = 0;
    foreach (block_row[b]) if (block_row[b] == row) weight++;
    return weight;
  endfunction

  function int unsigned column_weight(int unsigned col);
    int unsigned weight = 0;
    foreach (block_col[b]) if (block_col[b] == col) weight++;
    return weight;
  endfunction

  // Shift of the p-th block of a row
  function int unsigned port_shift(int unsigned row, int unsigned port);
    int unsigned seen = 0;
    foreach (block_row[b]) begin
      if (block_row[b] == row) begin
        if (seen == port) return block_shift[b];
        seen++;
      end
    end
    return 0;
  endfunction

  // Code window words
  function bit [23:0] window_word(int unsigned word);
    bit [23:0] value = '0;
    if (word == 0) begin
      value[1:0]   = 2'(field_code());
      value[3:2]   = 2'(z / 16 - 1);
      value[7:4]   = 4'(mb);
      value[13:8]  = 6'(nb);
      value[22:16] = 7'(blocks());
    end else begin
      value[3:0]   = 4'(block_row[word-1]);
      value[9:4]   = 6'(block_col[word-1]);
      value[15:10] = 6'(block_shift[word-1]);
      value[23:16] = 8'(block_h[word-1]);
    end
    return value;
  endfunction

  // Syndrome of a decision word, count of unsatisfied checks
  function int unsigned unsatisfied(byte unsigned decisions[]);
    int unsigned failed = 0;
    int unsigned check[];
    check = new[mb * z];
    foreach (check[c]) check[c] = 0;
    foreach (block_row[b]) begin
      for (int unsigned t = 0; t < z; t++) begin
        int unsigned node = block_col[b] * z + (t + block_shift[b]) % z;
        check[block_row[b]*z+t] ^= gf_mul(q, block_h[b], 32'(decisions[node]));
      end
    end
    foreach (check[c]) if (check[c] != 0) failed++;
    return failed;
  endfunction

  // CRC over the information bytes: 1 when the last four bytes match
  function bit crc_matches(byte unsigned decisions[]);
    int unsigned info_bits = k() * bits();
    int unsigned info_bytes = info_bits / 8;
    byte unsigned packed_bytes[];
    bit [31:0] crc = 32'hffff_ffff;
    bit [31:0] stored;
    packed_bytes = new[info_bytes];
    foreach (packed_bytes[i]) packed_bytes[i] = 0;
    for (int unsigned b = 0; b < info_bits; b++) begin
      int unsigned symbol = b / bits();
      int unsigned bit_index = b % bits();
      if (decisions[symbol][bit_index]) packed_bytes[b/8] |= 8'(1 << (b % 8));
    end
    for (int unsigned i = 0; i + 4 < info_bytes; i++) crc = crc32_update(crc, packed_bytes[i]);
    crc ^= 32'hffff_ffff;
    stored = {
      packed_bytes[info_bytes-1],
      packed_bytes[info_bytes-2],
      packed_bytes[info_bytes-3],
      packed_bytes[info_bytes-4]
    };
    return crc == stored;
  endfunction
endclass
