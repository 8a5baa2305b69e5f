[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS age_guard_rule.sv --top age_guard_rule
prep -top age_guard_rule

[files]
age_guard_rule.sv
