# Check pipeline proofs: arn_addr_translate and arn_range_matcher at 4 windows and 8 regions
# decision: Every decision of both lanes follows the access rule, translation included, under the windows of its translation cycle and the regions of the same commit

[tasks]
decision

[options]
timeout 180
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/arn_firewall.f formal/arn_formal_pkg.sv formal/arn_formal_matcher_pkg.sv formal/arn_formal_matcher.sv --top arn_formal_matcher
prep -top arn_formal_matcher

[files]
rtl rtl
formal dv/formal
