frp_replay_store.sv
frp_replay_read.sv
frp_replay.sv
