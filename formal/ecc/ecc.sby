[tasks]
single decoder
marks decoder
key_data key
key_parity key

[options]
mode bmc
depth 6

[engines]
smtbmc bitwuzla

[script]
single: read_slang -D FORMAL -D SYNTHESIS -f files.f --top sf_formal_ecc -G TwoMarks=0
marks:  read_slang -D FORMAL -D SYNTHESIS -f files.f --top sf_formal_ecc -G TwoMarks=1
key_data:   read_slang -D FORMAL -D SYNTHESIS -f files.f --top sf_formal_key -G Channel=1
key_parity: read_slang -D FORMAL -D SYNTHESIS -f files.f --top sf_formal_key -G Channel=4
decoder: prep -top sf_formal_ecc
key: prep -top sf_formal_key

[files]
files.f
