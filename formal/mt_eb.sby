[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang mt_eb.v mt_eb_formal.sv --top mt_eb_formal
prep -top mt_eb_formal

[files]
../rtl/common/mt_eb.v
mt_eb_formal.sv
