// ============================================================================
// bxb_tb_vectors.svh : frame vectors and message traces from the model
// ============================================================================

// One message of one lane, entries as {symbol, LDR}
typedef struct {
  int unsigned iteration;
  int unsigned row;
  int unsigned group;
  int unsigned port;
  int unsigned lane;
  int unsigned count;
  int unsigned decision;
  bit [12:0]   entry[32];
} bxb_tb_msg_t;

// Symbol record stride in bytes for K entries
function automatic int unsigned sym_stride(int unsigned k);
  return 16 * ((2 + 2 * k + 15) / 16);
endfunction

// ============================================================================
// One frame vector
// ============================================================================
class bxb_tb_vec;
  int unsigned  id;
  int unsigned  code_def;
  int unsigned  nm;
  int unsigned  iter_max;
  int unsigned  flags;
  int unsigned  punct_start;
  int unsigned  punct_len;
  int unsigned  short_start;
  int unsigned  short_len;
  int unsigned  offset;
  byte unsigned llr          [];
  byte unsigned soft_in      [];

  // model results
  int unsigned  status;
  int unsigned  iterations;
  bit           crc_checked;
  bit           crc_ok;
  int unsigned  u_total;
  int unsigned  v_total;
  int unsigned  v_short;
  byte unsigned decisions    [];
  byte unsigned soft_out     [];

  // lists E(n) from the model: count, gamma and nm entries per symbol, and
  // the model's record bytes at the vector's K (none without the flag)
  int unsigned  sym_k;
  int unsigned  sym_count    [];
  int unsigned  sym_gamma    [];
  bit [12:0]    sym_entry    [];
  byte unsigned sym_out      [];

  // encode jobs: information, model status and codeword
  bit           encode;
  byte unsigned info         [];
  byte unsigned codeword     [];

  // decodes of an encoded word: the source vector and the LLRs with the
  // sign of each codeword bit taken out
  int           from_encode = -1;
  byte unsigned llr_relative [];

  string        trace_path;
  bit           trace_loaded;
  bxb_tb_msg_t  u            [$ ];
  bxb_tb_msg_t  v            [$ ];

  function bit early_stop();
    return flags[0];
  endfunction

  function bit min_max();
    return !encode && flags[4];
  endfunction

  function bit has_lists();
    return sym_count.size() > 0;
  endfunction

  // Records of every symbol at K entries, packed as the interface
  // specification gives them
  function void pack_records(int unsigned k, ref byte unsigned bytes[]);
    int unsigned stride = sym_stride(k);
    bytes = new[sym_count.size() * stride];
    foreach (bytes[i]) bytes[i] = 0;
    foreach (sym_count[n]) begin
      int unsigned base = n * stride;
      bytes[base]   = 8'(sym_count[n]);
      bytes[base+1] = 8'(sym_gamma[n]);
      for (int unsigned i = 0; i < k && i < sym_count[n]; i++) begin
        bit [12:0] entry = sym_entry[n*nm+i];
        bytes[base+2+2*i] = entry[12:5];
        bytes[base+3+2*i] = 8'(entry[4:0]);
      end
    end
  endfunction

  // Expected record bytes at K: the model's where it packed this K, else
  // the packing of the model's lists
  function void expected_records(int unsigned k, ref byte unsigned bytes[]);
    if (k == sym_k && sym_out.size() > 0) bytes = sym_out;
    else pack_records(k, bytes);
  endfunction

  // Message trace, read on the first frame start of the vector. The model
  // writes it in groups of 16 checks (lane k of group g is check 16g + k);
  // it is regrouped here for a decoder of `lanes` lanes, which the
  // algorithm allows because the results do not depend on the grouping.
  function bit load_trace(int unsigned lanes);
    int    fd;
    string kind;
    bxb_tb_msg_t msg;
    bxb_tb_msg_t u_by_key[bit [63:0]];
    bxb_tb_msg_t v_by_key[bit [63:0]];
    int unsigned u_read = 0;
    int unsigned v_read = 0;
    if (trace_loaded) return 1;
    fd = $fopen(trace_path, "r");
    if (fd == 0) return 0;
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      int unsigned check;
      bit [63:0] key;
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d",
          msg.iteration,
          msg.row,
          msg.group,
          msg.port,
          msg.lane,
          msg.count,
          msg.decision
      ));
      foreach (msg.entry[i]) msg.entry[i] = '0;
      for (int unsigned i = 0; i < nm; i++) begin
        void'($fscanf(fd, "%h", msg.entry[i]));
      end

      // regroup by check
      check     = 16 * msg.group + msg.lane;
      msg.group = check / lanes;
      msg.lane  = check % lanes;
      key = {16'(msg.iteration), 16'(msg.row), 16'(msg.group), 8'(msg.port), 8'(msg.lane)};
      if (kind == "u") begin
        u_by_key[key] = msg;
        u_read++;
      end else begin
        v_by_key[key] = msg;
        v_read++;
      end
    end
    $fclose(fd);

    // (iteration, row, group, port, lane) order, the order of the decoder
    foreach (u_by_key[key]) u.push_back(u_by_key[key]);
    foreach (v_by_key[key]) v.push_back(v_by_key[key]);
    trace_loaded = 1;
    return (u_read == u_total) && (v_read == v_total) && (u.size() == u_total) &&
        (v.size() == v_total);
  endfunction
endclass

// ============================================================================
// Vector set of one test
// ============================================================================
class bxb_tb_vectors;
  string       dir;
  bxb_tb_code  codes[int unsigned];
  bxb_tb_vec   vecs[int unsigned];

  // Reset values of the offset tables by mode (1 for min-max), field and nm
  int unsigned offsets             [2][3][33];
  bit          offset_given        [2][3][33];

  local function void read_bytes(int fd, ref byte unsigned data[]);
    int unsigned count;
    void'($fscanf(fd, "%d", count));
    data = new[count];
    foreach (data[i]) void'($fscanf(fd, "%h", data[i]));
  endfunction

  function string load(string path);
    int    fd;
    string kind;
    int unsigned last_id = 0;
    dir = path;
    fd  = $fopen({path, "/vectors.txt"}, "r");
    if (fd == 0) return {"cannot open ", path, "/vectors.txt (run the vector generator first)"};
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      if (kind == "code") begin
        bxb_tb_code  code = new();
        int unsigned count;
        void'($fscanf(
            fd, "%d %d %d %d %d %d", code.index, code.q, code.z, code.mb, code.nb, count
        ));
        for (int unsigned b = 0; b < count; b++) begin
          int unsigned row, col, shift, h;
          void'($fscanf(fd, "%d %d %d %d", row, col, shift, h));
          code.block_row.push_back(row);
          code.block_col.push_back(col);
          code.block_shift.push_back(shift);
          code.block_h.push_back(h);
        end
        codes[code.index] = code;
      end else if (kind == "codename") begin
        int unsigned index, encodable;
        string name;
        void'($fscanf(fd, "%d %s %d", index, name, encodable));
        if (codes.exists(index)) begin
          codes[index].name      = name;
          codes[index].encodable = encodable[0];
        end
      end else if (kind == "offset" || kind == "offset_mm") begin
        int unsigned field, nm, value;
        int unsigned mode = (kind == "offset_mm");
        void'($fscanf(fd, "%d %d %d", field, nm, value));
        offsets[mode][field][nm] = value;
        offset_given[mode][field][nm] = 1;
      end else if (kind == "job") begin
        bxb_tb_vec vec = new();
        void'($fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d",
            vec.id,
            vec.code_def,
            vec.nm,
            vec.iter_max,
            vec.flags,
            vec.punct_start,
            vec.punct_len,
            vec.short_start,
            vec.short_len,
            vec.offset
        ));
        vec.trace_path = $sformatf("%s/job_%0d.trace", path, vec.id);
        vecs[vec.id]   = vec;
        last_id        = vec.id;
      end else if (kind == "encode") begin
        bxb_tb_vec vec = new();
        void'($fscanf(fd, "%d %d %d", vec.id, vec.code_def, vec.status));
        vec.encode   = 1;
        vecs[vec.id] = vec;
        last_id      = vec.id;
      end else if (kind == "info") begin
        read_bytes(fd, vecs[last_id].info);
      end else if (kind == "word") begin
        read_bytes(fd, vecs[last_id].codeword);
      end else if (kind == "llrrel") begin
        void'($fscanf(fd, "%d", vecs[last_id].from_encode));
        read_bytes(fd, vecs[last_id].llr_relative);
      end else if (kind == "llr") begin
        read_bytes(fd, vecs[last_id].llr);
      end else if (kind == "softin") begin
        read_bytes(fd, vecs[last_id].soft_in);
      end else if (kind == "expect") begin
        bxb_tb_vec vec = vecs[last_id];
        int unsigned checked, ok;
        void'($fscanf(
            fd,
            "%d %d %d %d %d %d %d",
            vec.status,
            vec.iterations,
            checked,
            ok,
            vec.u_total,
            vec.v_total,
            vec.v_short
        ));
        vec.crc_checked = checked[0];
        vec.crc_ok      = ok[0];
      end else if (kind == "dec") begin
        read_bytes(fd, vecs[last_id].decisions);
      end else if (kind == "softout") begin
        read_bytes(fd, vecs[last_id].soft_out);
      end else if (kind == "symk") begin
        void'($fscanf(fd, "%d", vecs[last_id].sym_k));
      end else if (kind == "symlist") begin
        bxb_tb_vec vec = vecs[last_id];
        int unsigned count;
        void'($fscanf(fd, "%d", count));
        vec.sym_count = new[count];
        vec.sym_gamma = new[count];
        vec.sym_entry = new[count * vec.nm];
        for (int unsigned n = 0; n < count; n++) begin
          void'($fscanf(fd, "%d %d", vec.sym_count[n], vec.sym_gamma[n]));
          for (int unsigned i = 0; i < vec.nm; i++) begin
            void'($fscanf(fd, "%h", vec.sym_entry[n*vec.nm+i]));
          end
        end
      end else if (kind == "symout") begin
        read_bytes(fd, vecs[last_id].sym_out);
      end else begin
        $fclose(fd);
        return {"unknown record '", kind, "' in ", path, "/vectors.txt"};
      end
    end
    $fclose(fd);
    if (vecs.size() == 0) return {"no job in ", path, "/vectors.txt"};
    foreach (vecs[i]) begin
      if (!codes.exists(vecs[i].code_def)) return $sformatf("vector %0d names a missing code", i);
      if (vecs[i].has_lists() && vecs[i].sym_count.size() != codes[vecs[i].code_def].n()) begin
        return $sformatf("vector %0d has lists of %0d symbols", i, vecs[i].sym_count.size());
      end
      if (vecs[i].sym_k > 0 && !vecs[i].has_lists()) begin
        return $sformatf("vector %0d has K %0d but no lists", i, vecs[i].sym_k);
      end
      // The model's own packing must agree with the interface specification
      if (vecs[i].sym_out.size() > 0) begin
        byte unsigned packed_bytes[];
        vecs[i].pack_records(vecs[i].sym_k, packed_bytes);
        if (packed_bytes.size() != vecs[i].sym_out.size()) begin
          return $sformatf("vector %0d: the model wrote %0d record bytes, K %0d gives %0d", i,
                           vecs[i].sym_out.size(), vecs[i].sym_k, packed_bytes.size());
        end
        foreach (packed_bytes[b]) begin
          if (packed_bytes[b] != vecs[i].sym_out[b]) begin
            return $sformatf("vector %0d: model record byte %0d is %h, its lists give %h", i, b,
                             vecs[i].sym_out[b], packed_bytes[b]);
          end
        end
      end
    end
    return "";
  endfunction
endclass
