syn/rtl/rfl_ram_sp_macros.v
syn/rtl/rfl_ram_1r1w_macros.v
syn/macros/fakeram7_256x32.v
syn/macros/fakeram_512x8.v
syn/macros/fakeregfile_128x64.v
