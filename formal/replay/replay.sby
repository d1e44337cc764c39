[tasks]
buffer
reach

[options]
buffer: mode bmc
buffer: depth 20
reach: mode cover
# each trace gets its VCD from yosys sim replaying the witness
vcd_sim on
reach: depth 20

[engines]
# yices reached the covers and the bounded steps faster than bitwuzla on this model
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL stg_pkg.sv stg_regmap_pkg.sv stg_fifo.sv stg_ram_sp.sv stg_replay_pkg.sv stg_replay_buf.sv stg_replay_fetch.sv stg_replay_parse.sv stg_replay_emit.sv stg_replay_lines.sv stg_replay_port.sv stg_replay.sv fv_replay.sv --top fv_replay
proc
# The parser, the emission stage and the line reader of each port are cut out before any cell
# merging: every output of theirs that the fetch, the buffer or the port's control reads is made
# free, and the harness constrains the free row that the line reader returns.
cutpoint w:u_dut.g_port*.u_port.free_row w:u_dut.g_port*.u_port.lines_idle
cutpoint w:u_dut.g_port*.u_port.line_read_req w:u_dut.g_port*.u_port.line_read_row
cutpoint w:u_dut.g_port*.u_port.line_valid w:u_dut.g_port*.u_port.line_data
cutpoint w:u_dut.g_port*.u_port.line_last w:u_dut.g_port*.u_port.parse_read_req
cutpoint w:u_dut.g_port*.u_port.parse_read_row w:u_dut.g_port*.u_port.req_valid
cutpoint w:u_dut.g_port*.u_port.req w:u_dut.g_port*.u_port.emit_next w:u_dut.g_port*.u_port.emit
cutpoint w:u_dut.g_port*.u_port.emit_last w:u_dut.g_port*.u_port.error_take
cutpoint w:u_dut.g_port*.u_port.error_kind w:u_dut.g_port*.u_port.error_offset
cutpoint w:u_dut.g_port*.u_port.discard_valid w:u_dut.g_port*.u_port.discard_count
cutpoint w:u_dut.g_port*.u_port.loops_done w:u_dut.g_port*.u_port.reemit_idle
prep -top fv_replay
buffer: chformal -cover -remove

[files]
rtl/stg_pkg.sv
rtl/stg_regmap_pkg.sv
rtl/lib/stg_fifo.sv
rtl/lib/stg_ram_sp.sv
rtl/replay/stg_replay_pkg.sv
rtl/replay/stg_replay_buf.sv
rtl/replay/stg_replay_fetch.sv
rtl/replay/stg_replay_parse.sv
rtl/replay/stg_replay_emit.sv
rtl/replay/stg_replay_lines.sv
rtl/replay/stg_replay_port.sv
rtl/replay/stg_replay.sv
formal/replay/fv_replay.sv
