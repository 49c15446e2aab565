// ============================================================================
// bxb_tb_paths.svh : decoder signals watched by the message monitors
// ============================================================================

// Every hierarchical reference of the testbench into the design is here.
`ifndef BXB_TB_PATHS_SVH
`define BXB_TB_PATHS_SVH

`define BXB_TB_DEC tb_top.dut.u_dec

// Frame start: the job handshake of the frame control, with its sequence number
`define BXB_TB_FRAME_START (`BXB_TB_DEC.u_path.u_sched.u_frame.job_valid && `BXB_TB_DEC.u_path.u_sched.u_frame.job_ready)
`define BXB_TB_FRAME_SEQ `BXB_TB_DEC.u_path.u_sched.u_frame.job.seq

// vnu_out: one msg_beat_t per lane, no backpressure
`define BXB_TB_VNU_OUT_VALID `BXB_TB_DEC.u_vnu.out_valid
`define BXB_TB_VNU_OUT_BEAT `BXB_TB_DEC.u_vnu.out_msg

// Soft-pass beats of the VNU, which carry E(n) lists instead of messages of
// the model trace.
`define BXB_TB_VNU_OUT_SOFT (`BXB_TB_DEC.u_vnu.out_valid && `BXB_TB_DEC.u_path.soft_busy)

// wr_msg: one cnp_beat_t per lane after the divide by h, no backpressure,
// and the port of the message from the tag. The divide output of the
// permutation unit is already rotated into bank order, so the scoreboard
// turns it back with the shift of each port.
`define BXB_TB_WR_MSG_VALID `BXB_TB_DEC.u_path.u_perm.div_out_valid
`define BXB_TB_WR_MSG_READY 1'b1
`define BXB_TB_WR_MSG_BEAT `BXB_TB_DEC.u_path.u_perm.div_out_msg
`define BXB_TB_WR_MSG_PORT `BXB_TB_DEC.u_path.u_perm.div_out_tag.port
`define BXB_TB_WR_MSG_ROTATED 1'b1

`endif
