[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top hn_formal_scoreboard hn_pkg.sv hn_cmd_pkg.sv hn_cmd_scoreboard.sv hn_formal_scoreboard.sv
prep -top hn_formal_scoreboard
flatten
memory_map
opt -full

[files]
../../rtl/hn_pkg.sv
../../rtl/cmd/hn_cmd_pkg.sv
../../rtl/cmd/hn_cmd_scoreboard.sv
hn_formal_scoreboard.sv
