replay/hm_replay_pkg.sv
replay/hm_replay_alloc.sv
replay/hm_replay_writer.sv
replay/hm_replay_reader.sv
replay/hm_replay.sv
