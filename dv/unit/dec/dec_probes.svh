// ============================================================================
// dec_probes.svh : decoder core signals watched by the testbench
// ============================================================================

`ifndef DEC_PROBES_SVH
`define DEC_PROBES_SVH

`define DEC_CORE tb_dec.dut

// vnu_out, lane order, one msg_beat_t per lane and a dec_tag_t per beat
`define DEC_VNU_OUT_VALID `DEC_CORE.vnu_out_valid
`define DEC_VNU_OUT_MSG `DEC_CORE.vnu_out_msg
`define DEC_VNU_OUT_TAG `DEC_CORE.vnu_out_tag

// Soft pass of a flagged frame, whose VNU beats are no decoding messages
`define DEC_SOFT_BUSY `DEC_CORE.u_path.soft_busy

// wr_msg, the output of the divide by h, no backpressure
`define DEC_WR_MSG_VALID `DEC_CORE.u_path.div_out_valid
`define DEC_WR_MSG_MSG `DEC_CORE.u_path.div_out_msg
`define DEC_WR_MSG_TAG `DEC_CORE.u_path.div_out_tag

// Issue pulse of the scheduler, read path into the VNU, CNP input and CNP
// credit, for the issue rate
`define DEC_SCHED_ISSUE `DEC_CORE.u_path.u_sched.u_issue.issue
`define DEC_VNU_IN_VALID `DEC_CORE.vnu_in_valid
`define DEC_VNU_IN_TAG `DEC_CORE.vnu_in_tag
`define DEC_VNU_IN_REQ `DEC_CORE.vnu_in_req
`define DEC_CNP_IN_VALID `DEC_CORE.cnp_in_valid
`define DEC_CNP_IN_CTL `DEC_CORE.cnp_in_ctl
`define DEC_CNP_IN_TAG `DEC_CORE.cnp_in_tag
`define DEC_CNP_IN_MSG `DEC_CORE.cnp_in_msg
`define DEC_CNP_CREDIT `DEC_CORE.cnp_credit

// CNP output handshake and the zero test, for a beat held at an early stop
`define DEC_CNP_OUT_VALID `DEC_CORE.u_cnp.out_valid
`define DEC_CNP_OUT_READY `DEC_CORE.u_cnp.out_ready
`define DEC_ZERO_WAIT `DEC_CORE.u_path.u_sched.u_frame.zero_wait
`define DEC_ZERO_VALID `DEC_CORE.u_path.u_sched.u_frame.zero_valid
`define DEC_ZERO_ALL `DEC_CORE.u_path.u_sched.u_frame.zero_all

// Set to 1 when the wr_msg signals above are taken after the write shifter,
// so lane k of a port with shift s shows on bank (k + s) mod 16.
`define DEC_WR_MSG_BANK_ORDER 1

`endif
