# Lemma N of gov_formal.sv is proved by task lemmaN on the large build and
# lemmaN_small on the small one, taking lemmas 1 to N - 1 as given.
[tasks]
--pycode-begin--
for n in range(1, 31):
    output(f"lemma{n} prove")
    output(f"lemma{n}_small prove small")
--pycode-end--
split
early_backstop early
early_cap early
cover

[options]
prove: mode prove
prove: depth 2
prove: timeout 360
split: mode bmc
split: depth 1
early: mode bmc
early: depth 14
early: expect fail
cover: mode cover
cover: depth 15

[engines]
# Bitwuzla decides the two products and the last partial product far sooner
--pycode-begin--
for n in range(1, 31):
    solver = "bitwuzla" if n in (5, 10, 27) else "yices"
    output(f"lemma{n}: smtbmc {solver}")
    output(f"lemma{n}_small: smtbmc {solver}")
--pycode-end--
split: smtbmc yices
early: smtbmc yices
cover: smtbmc yices

[script]
--pycode-begin--
for n in range(1, 31):
    output(f"lemma{n}: read_slang -I. -DGOV_GOAL={n} pud_ldpc_gov.v gov_formal.sv --top gov_formal")
    output(f"lemma{n}_small: read_slang -I. -DPUD_SMALL -DGOV_GOAL={n} pud_ldpc_gov.v gov_formal.sv --top gov_formal")
--pycode-end--
split: read_slang gov_split.sv --top gov_split
early_backstop: read_slang -I. -DGOV_EARLY -DGOV_GOAL=12 pud_ldpc_gov.v gov_formal.sv --top gov_formal
early_cap: read_slang -I. -DGOV_EARLY -DGOV_GOAL=29 pud_ldpc_gov.v gov_formal.sv --top gov_formal
cover: read_slang -I. -DGOV_GOAL=29 pud_ldpc_gov.v gov_formal.sv --top gov_formal
~split: prep -top gov_formal
split: prep -top gov_split

[files]
rtl/include/pud_defs.vh
rtl/engine/pud_ldpc_gov.v
formal/engine/gov_formal.sv
formal/engine/gov_split.sv
