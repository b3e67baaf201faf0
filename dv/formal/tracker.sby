# Tracker proofs at 8 tags, 8 fault slots, 8 read lines and a decision queue of 4
# tag: A tag is taken only while free, never to both lanes, and every tag is in exactly one place
# fault: A fault slot is taken only while free, never to both lanes, and every slot is in exactly one place
# line: A read line is taken only while free, never twice in a cycle, and every line is in exactly one place
# axi_id: An AXI ID is reused only after every response of its previous request has arrived and left

[tasks]
tag
fault
line
axi_id

[options]
tag: timeout 60
fault: timeout 60
line: timeout 480
axi_id: timeout 60
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
tag: read_slang -D FORMAL_TAG -D FORMAL_TAG_COUNT -f rtl/arn_firewall.f -f formal/arn_formal_tracker.f --top arn_formal_tracker
fault: read_slang -D FORMAL_FAULT -f rtl/arn_firewall.f -f formal/arn_formal_tracker.f --top arn_formal_tracker
line: read_slang -D FORMAL_LINE -f rtl/arn_firewall.f -f formal/arn_formal_tracker.f --top arn_formal_tracker
axi_id: read_slang -D FORMAL_AXI_ID -D FORMAL_TAG_COUNT -f rtl/arn_firewall.f -f formal/arn_formal_tracker.f --top arn_formal_tracker
prep -top arn_formal_tracker

[files]
rtl rtl
formal dv/formal
