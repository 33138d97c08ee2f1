[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -f files.f --top sf_formal_maint
prep -top sf_formal_maint

[files]
files.f
