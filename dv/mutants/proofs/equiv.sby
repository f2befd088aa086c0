[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_rtlil miter.il
async2sync
hierarchy -top miter

[files]
miter.il
