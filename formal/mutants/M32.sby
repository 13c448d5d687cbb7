[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --libmap libraries.map -I GOLD/rtl/include GOLD/formal/mutants/M32.sv --top iol_power_image_reload_miter_cfg
prep -top iol_power_image_reload_miter
memory_map
opt -fast

[file libraries.map]
library gold GOLD/rtl/power/iol_power_image_reload.v;
library gate GATE/rtl/power/iol_power_image_reload.v;
