fnp_cmd_pkg.sv
fnp_cmd_fetch.sv
fnp_cmd_decode.sv
fnp_cmd_scoreboard.sv
fnp_cmd_loop.sv
fnp_cmd_operand.sv
fnp_cmd_step_queue.sv
fnp_cmd_issue.sv
fnp_cmd_preload.sv
fnp_cmd_dispatch.sv
fnp_cmd_control.sv
fnp_cmd.sv
