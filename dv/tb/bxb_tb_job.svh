// ============================================================================
// bxb_tb_job.svh : one submitted job, its buffers and expected outcome
// ============================================================================

typedef enum int {
  EXPECT_MODEL,
  EXPECT_ABORTED,
  EXPECT_ABORTED_OR_MODEL,
  EXPECT_READ_ERROR,
  EXPECT_DEC_WRITE_ERROR,
  EXPECT_SOFT_WRITE_ERROR,
  EXPECT_DESC_ERROR,
  EXPECT_INVALID_DESC,
  EXPECT_INVALID_CODE,
  EXPECT_LOST,
  EXPECT_INFO_READ_ERROR,
  EXPECT_CW_WRITE_ERROR,
  EXPECT_SYM_WRITE_ERROR
} bxb_tb_expect_e;

// Status codes of the completion record
localparam int unsigned STATUS_OK = 0;
localparam int unsigned STATUS_DECODE_FAIL = 1;
localparam int unsigned STATUS_CRC_FAIL = 2;
localparam int unsigned STATUS_INVALID_DESC = 3;
localparam int unsigned STATUS_INVALID_CODE = 4;
localparam int unsigned STATUS_DESC_BUS_ERR = 5;
localparam int unsigned STATUS_DATA_BUS_ERR = 6;
localparam int unsigned STATUS_ABORTED = 7;
localparam int unsigned STATUS_NOT_ENCODABLE = 8;
localparam int unsigned STATUS_CODES = 9;

localparam int unsigned TYPE_DECODE = 0;
localparam int unsigned TYPE_ENCODE = 1;

localparam byte unsigned DEC_CANARY = 8'ha5;
localparam byte unsigned SOFT_CANARY = 8'h5a;

// Descriptor flags
localparam int unsigned FLAG_EARLY_STOP = 1;
localparam int unsigned FLAG_CRC_EN = 2;
localparam int unsigned FLAG_HARQ_IN = 4;
localparam int unsigned FLAG_HARQ_OUT = 8;
localparam int unsigned FLAG_MIN_MAX = 16;
localparam int unsigned FLAG_SYM_OUT = 32;

// Completion record as read from memory
typedef struct {
  bit [31:0]   tag;
  int unsigned status;
  int unsigned iterations;
  bit [7:0]    flags;
  int unsigned ring;
  int unsigned slot;
  int unsigned seq;
  bit          phase;
  bit [31:0]   phase_word;
  bit [15:0]   slot_word;
  bit [15:0]   seq_word;
} bxb_tb_record_t;

class bxb_tb_job;
  int unsigned            id;
  bxb_tb_vec              vec;
  bxb_tb_code             code;
  int unsigned            code_entry;
  int unsigned            ring;
  int unsigned            slot;
  bit              [31:0] tag;
  bxb_tb_expect_e         expect_kind;

  // descriptor fields that a test may break
  int unsigned            type_field;
  int unsigned            nm;
  int unsigned            iter_max;
  int unsigned            flags;
  int unsigned            llr_len;

  bxb_tb_region           llr;
  bxb_tb_region           soft_in;
  bxb_tb_region           soft_out;
  bxb_tb_region           dec;
  longint unsigned        desc_address;

  // symbol output: K as written, the buffer and the address written, which
  // a validation test may move off the buffer
  int unsigned            sym_k;
  bxb_tb_region           sym;
  longint unsigned        sym_address;
  bit                     reserved_junk;

  // encode jobs, and the encode job whose codeword a decode job carries
  bit                     encode;
  bxb_tb_job              source;
  int unsigned            info_len;
  bxb_tb_region           info;
  bxb_tb_region           cw;
  longint unsigned        cw_address;
  int                     encode_flags       = -1;

  // runtime
  bit                     fetched;
  int unsigned            seq;
  bit                     frame_seen;
  bit                     done;
  bxb_tb_record_t         record;
  longint unsigned        record_address;
  longint unsigned        submit_cycle;
  longint unsigned        start_cycle;
  longint unsigned        done_cycle;
  byte unsigned           soft_in_copy       [];

  // message comparison state
  int unsigned            u_next;
  int unsigned            v_group;
  int unsigned            v_group_ports_done;
  bit                     v_port_used        [8 ];
  int unsigned            u_extra;
  int unsigned            v_extra;
  int unsigned            msg_mismatches;
  int unsigned            mismatches;
  int unsigned            short_seen;
  int unsigned            soft_messages;
  longint unsigned        soft_first_cycle;
  longint unsigned        soft_last_cycle;
  string                  first_mismatch;

  function string name();
    string kind = encode ? "encode " : min_max() ? "min-max " : "";
    return $sformatf("%sjob %0d (vector %0d, ring %0d slot %0d)", kind, id, vec.id, ring, slot);
  endfunction

  function bit min_max();
    return !encode && (flags & FLAG_MIN_MAX) != 0;
  endfunction

  function bit sym_out();
    return !encode && (flags & FLAG_SYM_OUT) != 0;
  endfunction

  function bit decoded(int unsigned status);
    return status inside {STATUS_OK, STATUS_DECODE_FAIL, STATUS_CRC_FAIL};
  endfunction

  // Encode descriptor. The bytes that an encode job ignores carry values that
  // a decode descriptor would refuse, and encode_flags, where set, takes the
  // place of the flags byte.
  function void encode_descriptor(ref byte unsigned bytes[64]);
    foreach (bytes[i]) bytes[i] = 8'(8'h3c + 8'(7 * i));
    if (encode_flags >= 0) bytes[4] = 8'(encode_flags);
    bytes[0] = 8'(type_field);
    bytes[1] = 8'(code_entry);
    bytes[2] = 8'd2;
    bytes[3] = 8'd0;
    for (int i = 0; i < 4; i++) begin
      bytes[8+i]  = tag[8*i+:8];
      bytes[12+i] = 8'(info_len >> (8 * i));
    end
    for (int i = 0; i < 8; i++) begin
      bytes[16+i] = 8'(info.base >> (8 * i));
      bytes[40+i] = 8'(cw_address >> (8 * i));
    end
  endfunction

  // Descriptor bytes as the host writes them
  function void descriptor(ref byte unsigned bytes[64]);
    longint unsigned soft_in_address = (soft_in != null) ? soft_in.base : 0;
    longint unsigned soft_out_address = (soft_out != null) ? soft_out.base : 0;
    if (encode) begin
      encode_descriptor(bytes);
      return;
    end
    foreach (bytes[i]) bytes[i] = 0;
    bytes[0] = 8'(type_field);
    bytes[1] = 8'(code_entry);
    bytes[2] = 8'(nm);
    bytes[3] = 8'(iter_max);
    bytes[4] = 8'(flags);
    bytes[5] = 8'(sym_k);
    if (reserved_junk) begin
      bytes[6] = 8'h9e;
      bytes[7] = 8'h61;
    end
    for (int i = 0; i < 4; i++) begin
      bytes[8+i]  = tag[8*i+:8];
      bytes[12+i] = 8'(llr_len >> (8 * i));
    end
    for (int i = 0; i < 8; i++) begin
      bytes[16+i] = 8'(llr.base >> (8 * i));
      bytes[24+i] = 8'(soft_in_address >> (8 * i));
      bytes[32+i] = 8'(soft_out_address >> (8 * i));
      bytes[40+i] = 8'(dec.base >> (8 * i));
    end
    bytes[48] = 8'(vec.punct_start);
    bytes[49] = 8'(vec.punct_start >> 8);
    bytes[50] = 8'(vec.punct_len);
    bytes[51] = 8'(vec.punct_len >> 8);
    bytes[52] = 8'(vec.short_start);
    bytes[53] = 8'(vec.short_start >> 8);
    bytes[54] = 8'(vec.short_len);
    bytes[55] = 8'(vec.short_len >> 8);
    for (int i = 0; i < 8; i++) bytes[56+i] = 8'(sym_address >> (8 * i));
  endfunction
endclass
