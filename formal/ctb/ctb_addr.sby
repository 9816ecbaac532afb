[tasks]
small
full_range
full_routing
full_skew
full_address
full_injective

[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
small: read_slang -DFORMAL -I. mfh_rotator.sv mfh_ctb_addr.sv ctb_addr_props.sv --top ctb_addr_props -G LANES_P=4 -G MAX_K_P=8 -G KS_W_P=5
full_range: read_slang -DFORMAL -I. mfh_rotator.sv mfh_ctb_addr.sv ctb_addr_props.sv --top ctb_addr_props -G PROPS_P=6'b000001
full_routing: read_slang -DFORMAL -I. mfh_rotator.sv mfh_ctb_addr.sv ctb_addr_props.sv --top ctb_addr_props -G PROPS_P=6'b000110
full_skew: read_slang -DFORMAL -I. mfh_rotator.sv mfh_ctb_addr.sv ctb_addr_props.sv --top ctb_addr_props -G PROPS_P=6'b001000
full_address: read_slang -DFORMAL -I. mfh_rotator.sv mfh_ctb_addr.sv ctb_addr_props.sv --top ctb_addr_props -G PROPS_P=6'b010000
full_injective: read_slang -DFORMAL -I. mfh_rotator.sv mfh_ctb_addr.sv ctb_addr_props.sv --top ctb_addr_props -G PROPS_P=6'b100000
prep -top ctb_addr_props

[files]
../../rtl/mfh_assert.svh
../../rtl/mfh_rotator.sv
../../rtl/mfh_ctb_addr.sv
ctb_addr_props.sv
