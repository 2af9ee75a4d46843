[tasks]
depth2
depth5
depth8

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
depth2: read_slang ura_fifo.sv ura_fifo_formal.sv --top ura_fifo_formal -G DEPTH=2
depth5: read_slang ura_fifo.sv ura_fifo_formal.sv --top ura_fifo_formal -G DEPTH=5
depth8: read_slang ura_fifo.sv ura_fifo_formal.sv --top ura_fifo_formal -G DEPTH=8
prep -top ura_fifo_formal

[files]
../../../rtl/common/ura_fifo.sv
ura_fifo_formal.sv
