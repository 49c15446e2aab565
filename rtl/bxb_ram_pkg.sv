// ============================================================================
// bxb_ram_pkg.sv : RAM macro tables and tiling choice
// ============================================================================

package bxb_ram_pkg;

  // Arrays of more bits than this go to macros when macros are enabled, so
  // builds without macros never read it
  /* verilator lint_off UNUSEDPARAM */
  localparam longint unsigned FLOP_BITS_MAX = 4096;
  /* verilator lint_on UNUSEDPARAM */

  typedef enum logic {
    RAM_REGFILE,
    RAM_SINGLE
  } ram_family_e;

  // ==========================================================================
  // Macro tables
  // ==========================================================================
  // The kind numbers select the macro instance in each wrapper. Areas are the
  // LEF outlines in units of 0.01 um^2.
  function automatic int unsigned macro_kinds(input ram_family_e family);
    return (family == RAM_REGFILE) ? 3 : 9;
  endfunction

  function automatic longint unsigned macro_depth(input ram_family_e family,
                                                  input int unsigned kind);
    if (family == RAM_REGFILE) begin
      case (kind)
        0:       return 32;
        1:       return 64;
        default: return 128;
      endcase
    end
    case (kind)
      0, 1, 2, 3: return 64;
      4:          return 128;
      5, 6, 7:    return 256;
      default:    return 2048;
    endcase
  endfunction

  function automatic longint unsigned macro_width(input ram_family_e family,
                                                  input int unsigned kind);
    if (family == RAM_REGFILE) begin
      case (kind)
        0:       return 46;
        default: return 64;
      endcase
    end
    case (kind)
      0:       return 21;
      1:       return 25;
      2:       return 28;
      3:       return 256;
      4:       return 64;
      5:       return 32;
      6:       return 34;
      7:       return 256;
      default: return 39;
    endcase
  endfunction

  function automatic longint unsigned macro_area(input ram_family_e family,
                                                 input int unsigned kind);
    if (family == RAM_REGFILE) begin
      case (kind)
        0:       return 10214;
        1:       return 23408;
        default: return 28090;
      endcase
    end
    case (kind)
      0:       return 6171;
      1:       return 7866;
      2:       return 8778;
      3:       return 155610;
      4:       return 36115;
      5:       return 35112;
      6:       return 37506;
      7:       return 279300;
      default: return 338698;
    endcase
  endfunction

  // ==========================================================================
  // Tiling
  // ==========================================================================
  function automatic longint unsigned tiling_area(input ram_family_e family,
                                                  input int unsigned kind, input int unsigned width,
                                                  input int unsigned depth);
    longint unsigned rows;
    longint unsigned cols;
    rows = (longint'(depth) + macro_depth(family, kind) - 1) / macro_depth(family, kind);
    cols = (longint'(width) + macro_width(family, kind) - 1) / macro_width(family, kind);
    return rows * cols * macro_area(family, kind);
  endfunction

  // Smallest tiled area, the lower kind on a tie
  function automatic int unsigned best_kind(input ram_family_e family, input int unsigned width,
                                            input int unsigned depth);
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < macro_kinds(family); kind++) begin
      if (tiling_area(family, kind, width, depth) < tiling_area(family, best, width, depth)) begin
        best = kind;
      end
    end
    return best;
  endfunction

endpackage
