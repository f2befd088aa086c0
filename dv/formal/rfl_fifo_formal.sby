[tasks]
depth4
depth3

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
depth4: read_slang rfl_fifo.v rfl_fifo_formal.sv --top rfl_fifo_formal -G DEPTH=4 -G AW=2
depth3: read_slang rfl_fifo.v rfl_fifo_formal.sv --top rfl_fifo_formal -G DEPTH=3 -G AW=2
prep -top rfl_fifo_formal
async2sync

[files]
rtl/common/rfl_fifo.v
dv/formal/rfl_fifo_formal.sv
