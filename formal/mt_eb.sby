[tasks]
prove
cover
prove_eager prove eager
cover_eager cover eager

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
~eager: read_slang mt_eb.v mt_eb_formal.sv --top mt_eb_formal
eager: read_slang mt_eb.v mt_eb_formal.sv --top mt_eb_formal -G EAGER_LOAD=1
prep -top mt_eb_formal

[files]
../rtl/common/mt_eb.v
mt_eb_formal.sv
