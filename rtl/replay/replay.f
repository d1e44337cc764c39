rtl/replay/stg_replay_pkg.sv
rtl/replay/stg_replay_buf.sv
rtl/replay/stg_replay_fetch.sv
rtl/replay/stg_replay_parse.sv
rtl/replay/stg_replay_emit.sv
rtl/replay/stg_replay_lines.sv
rtl/replay/stg_replay_port.sv
rtl/replay/stg_replay.sv
