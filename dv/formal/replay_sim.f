+incdir+rtl/common
rtl/common/frp_pkg.sv
rtl/common/frp_fifo.sv
rtl/common/frp_ram_sp.sv
rtl/common/frp_ram_1r1w.sv
rtl/replay/frp_replay_store.sv
rtl/replay/frp_replay_read.sv
rtl/replay/frp_replay.sv
dv/formal/frp_formal_replay.sv
dv/formal/frp_formal_replay_tb.sv
