[options]
mode bmc
depth 4
expect fail

[engines]
smtbmc yices

[script]
read_slang -DLHN_ASAP7 lhn_ram_1r1w.sv fakeregfile.sv --top lhn_ram_1r1w -G Depth=192 -G Width=256
rename lhn_ram_1r1w gold
copy gold gate
select -assert-count 2 gate/w:g_row[*].row_rd_en %ci3 t:$logic_and %i
chtype -set $logic_or gate/w:g_row[*].row_rd_en %ci3 t:$logic_and %i
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
prep -top miter
setundef -zero -init -params

[files]
../../../rtl/lhn_ram_1r1w.sv
fakeregfile.sv
