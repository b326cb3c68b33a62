[tasks]
cover
bmc

[options]
cover: mode cover
cover: depth 25
cover: vcd off
bmc: mode bmc
bmc: depth 18

[engines]
cover: smtbmc yices
bmc: abc bmc3

[script]
read_rtlil model.il
bmc: techmap
bmc: opt -fast
setundef -anyseq

[files]
model.il
