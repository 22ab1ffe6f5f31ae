frp_tx_queue_pkg.sv
frp_tx_queue_fifo.sv
frp_tx_queue_store.sv
frp_tx_queue_credit.sv
frp_tx_queue_fmt.sv
frp_tx_queue_mark.sv
frp_tx_queue.sv
