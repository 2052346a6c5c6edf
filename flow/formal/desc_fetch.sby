# kudu_desc_fetch: at most three re-fetches (four reads per fetch, torn only
# after all four), the active set changes only on load_active_i and the shadow
# only with done_o. Every input free. Default parameters, and AXI_AW = 20 with
# MAX_SAMPLES = 300 as unit_desc_fetch runs.
[tasks]
default
aw20

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
default: read_slang -DFORMAL -DSYNTHESIS --top kudu_formal_desc_fetch kudu_pkg.sv kudu_desc_fetch.sv kudu_formal_reset.sv kudu_formal_desc_fetch.sv
aw20: read_slang -DFORMAL -DSYNTHESIS -G AXI_AW=20 -G MAX_SAMPLES=300 --top kudu_formal_desc_fetch kudu_pkg.sv kudu_desc_fetch.sv kudu_formal_reset.sv kudu_formal_desc_fetch.sv
prep -top kudu_formal_desc_fetch

[files]
../../rtl/kudu_pkg.sv
../../rtl/kudu_desc_fetch.sv
kudu_formal_reset.sv
kudu_formal_desc_fetch.sv
