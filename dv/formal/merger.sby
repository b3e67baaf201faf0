# Response merger proofs (arn_rsp_merger with its order table and slot memory) at 8 tags and
# 8 fault slots, 2 order-list sets of 1 way with 1 overflow entry (fault: 2 overflow entries, so
# that one header flit's four keys never fill a set, which the specification exempts).
# The inputs follow rtl/arn_merger_inputs_checker.sv, read as assumptions. Every register and
# RAM entry that reset leaves undefined starts at zero. No read data enters the merger.
# order: Responses of an ordered key leave in allocation order
# once: A slot is answered only while allocated and unanswered, once per allocation, a tag after its done
# answer: A complete allocation with every earlier one answered leaves within 5 idle link cycles
# fault: A fault with nothing earlier on its key leaves within 5 cycles at zero load, link always ready
# fault_idle: A fault with nothing earlier on its key leaves within 5 idle link cycles at zero load
# cover: The depth reaches four answers on one list, appends on both lanes and at the tail, reuse and bypass

[tasks]
order
once
answer
fault
fault_idle
cover

[options]
order: timeout 300
once: timeout 420
answer: timeout 180
fault: timeout 240
fault_idle: timeout 240
cover: timeout 120
cover: mode cover
~cover: mode bmc
cover: depth 12
order: depth 10
once: depth 10
answer: depth 15
fault: depth 15
fault_idle: depth 16
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
order: read_slang -D ARN_FORMAL_MERGER -f rtl/arn_firewall.f rtl/arn_merger_inputs_checker.sv formal/arn_formal_merger.sv --top arn_formal_merger -G Check=0
once: read_slang -D ARN_FORMAL_MERGER -f rtl/arn_firewall.f rtl/arn_merger_inputs_checker.sv formal/arn_formal_merger.sv --top arn_formal_merger -G Check=1
answer: read_slang -D ARN_FORMAL_MERGER -f rtl/arn_firewall.f rtl/arn_merger_inputs_checker.sv formal/arn_formal_merger.sv --top arn_formal_merger -G Check=2
fault: read_slang -D ARN_FORMAL_MERGER -f rtl/arn_firewall.f rtl/arn_merger_inputs_checker.sv formal/arn_formal_merger.sv --top arn_formal_merger -G Check=3 -G NumOrderOverflow=2 -G Absolute=1
fault_idle: read_slang -D ARN_FORMAL_MERGER -f rtl/arn_firewall.f rtl/arn_merger_inputs_checker.sv formal/arn_formal_merger.sv --top arn_formal_merger -G Check=3 -G NumOrderOverflow=2
cover: read_slang -D ARN_FORMAL_MERGER -f rtl/arn_firewall.f rtl/arn_merger_inputs_checker.sv formal/arn_formal_merger.sv --top arn_formal_merger -G Check=4
prep -top arn_formal_merger
flatten
memory_map
opt -fast
setundef -zero -init

[files]
rtl rtl
formal dv/formal
