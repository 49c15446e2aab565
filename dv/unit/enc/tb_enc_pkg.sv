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
