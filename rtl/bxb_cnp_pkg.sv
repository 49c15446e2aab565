// ============================================================================
// bxb_cnp_pkg.sv : block arithmetic of the CNP rings
// ============================================================================

package bxb_cnp_pkg;
  import bxb_pkg::*;

  typedef logic [CNP_BASE_W-1:0] cnp_base_t;
  typedef logic [CNP_ADDR_W-1:0] cnp_addr_t;

  // Entry 0 of a block: the U rings keep their own base, the others take
  // the low bits of the common one
  function automatic cnp_addr_t block_addr(input logic from_input, input int unsigned depth,
                                           input cnp_base_t base, input cnp_addr_t ubase);
    return from_input ? ubase : cnp_addr_t'(base & cnp_base_t'(depth - 1));
  endfunction

  function automatic cnp_base_t block_end(input cnp_base_t base, input logic [NM_W-1:0] nm);
    return base + cnp_base_t'(cnp_block(nm));
  endfunction

  // A block fits when it ends at most DEPTH entries above the reader; a
  // reader already past it counts as free
  function automatic logic block_fits(input cnp_base_t block_last, input cnp_base_t progress,
                                      input int unsigned depth);
    cnp_base_t distance;
    distance = block_last - progress;
    return distance[CNP_BASE_W-1] || (32'(distance) <= depth);
  endfunction

endpackage
