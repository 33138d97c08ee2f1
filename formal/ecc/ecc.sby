[tasks]
single
marks

[options]
mode bmc
depth 5

[engines]
smtbmc bitwuzla

[script]
single: read_slang -D FORMAL -D SYNTHESIS -f files.f --top sf_formal_ecc -G TwoMarks=0
marks:  read_slang -D FORMAL -D SYNTHESIS -f files.f --top sf_formal_ecc -G TwoMarks=1
prep -top sf_formal_ecc

[files]
files.f
