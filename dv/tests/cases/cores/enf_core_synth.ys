hierarchy -check -auto-top
synth -flatten -noabc
dfflegalize -cell $_DFF_P_ x
abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX
opt_clean
tee -o /dev/stdout stat
