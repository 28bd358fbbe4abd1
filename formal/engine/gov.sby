[tasks]
prove
prove_small
hold
split
early
cover

[options]
prove: mode bmc
prove: depth 15
prove_small: mode bmc
prove_small: depth 15
prove: timeout 120
prove_small: timeout 120
hold: mode bmc
hold: depth 2
split: mode bmc
split: depth 1
early: mode bmc
early: depth 15
early: expect fail
cover: mode cover
cover: depth 15

[engines]
prove: abc bmc3
prove_small: abc bmc3
early: abc bmc3
hold: smtbmc yices
split: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -I. pud_ldpc_gov.v gov_formal.sv --top gov_formal
prove_small: read_slang -I. -DPUD_SMALL pud_ldpc_gov.v gov_formal.sv --top gov_formal
hold: read_slang -I. -DGOV_HOLD pud_ldpc_gov.v gov_formal.sv --top gov_formal
split: read_slang gov_split.sv --top gov_split
early: read_slang -I. -DGOV_EARLY pud_ldpc_gov.v gov_formal.sv --top gov_formal
cover: read_slang -I. pud_ldpc_gov.v gov_formal.sv --top gov_formal
~split: prep -top gov_formal
split: prep -top gov_split

[files]
rtl/include/pud_defs.vh
rtl/engine/pud_ldpc_gov.v
formal/engine/gov_formal.sv
formal/engine/gov_split.sv
