# the out-of-band clock and the pins it forwards sit together, as at the pads
set_io_pin_constraint -group -order -pin_names {fc_clk fc_tx_clk fc_tx_data fc_tx_sync}
