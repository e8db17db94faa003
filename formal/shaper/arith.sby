# Booth partial products, carry-save tree and one adder against plain multiplies; combinational, so a
# proof at depth 1 is complete. contract_*: one multiply through its own tree directly against `*`;
# mac_*: two multiplies, an addend and the merged constant in one tree, with the contract assumed.
[tasks]
contract_4x4
contract_4x6
contract_5x6
contract_6x6
contract_7x7
contract_8x8
mac_4x4

[options]
mode prove
depth 1
timeout 400

[engines]
smtbmc bitwuzla

[script]
contract_4x4: read_slang --top arith_harness -G MCAND_W=4 -G MPLIER_W=4 -G MAC=0 -F rtl/opah_shaper.f arith_harness.sv
contract_4x6: read_slang --top arith_harness -G MCAND_W=4 -G MPLIER_W=6 -G PROD_W=12 -G MAC=0 -F rtl/opah_shaper.f arith_harness.sv
contract_5x6: read_slang --top arith_harness -G MCAND_W=5 -G MPLIER_W=6 -G PROD_W=13 -G MAC=0 -F rtl/opah_shaper.f arith_harness.sv
contract_6x6: read_slang --top arith_harness -G MCAND_W=6 -G MPLIER_W=6 -G MAC=0 -F rtl/opah_shaper.f arith_harness.sv
contract_7x7: read_slang --top arith_harness -G MCAND_W=7 -G MPLIER_W=7 -G MAC=0 -F rtl/opah_shaper.f arith_harness.sv
contract_8x8: read_slang --top arith_harness -G MCAND_W=8 -G MPLIER_W=8 -G MAC=0 -F rtl/opah_shaper.f arith_harness.sv
mac_4x4: read_slang --top arith_harness -G MCAND_W=4 -G MPLIER_W=4 -G MAC=1 -F rtl/opah_shaper.f arith_harness.sv
prep -top arith_harness

[files]
rtl rtl
formal/shaper/arith_harness.sv
