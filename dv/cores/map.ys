# Gate mapping of one scan core, read and given its top beforehand

synth -flatten -noabc
dfflegalize -cell $_DFF_P_ x
abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX

# Keep the register names, which the chain descriptions use
setattr -set keep 1 w:*_q
opt_clean -purge
techmap -map dv/cores/gates_map.v
opt_clean -purge
stat
