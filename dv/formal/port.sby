# Port proofs at the proof size
# deny: No denied, malformed or refused request reaches AR or AW, and no refused request's data reaches W
# response: Exactly one response per request, with the specified fields, a refusal FAULT with reason RATE and no data, within the bound
# order: Responses of an ordered key leave in request order
# owner: One owner per AXI ID, tag, fault slot and read line
# reach: A certain refusal is decided, regulated and accepted requests reach AXI and tracked data reaches W

[tasks]
deny
response
order
owner
reach

[options]
~reach: mode bmc
reach: mode cover
deny: timeout 2100
response: timeout 780
order: timeout 360
owner: timeout 2040
reach: timeout 240
vcd_sim on
deny: depth 11
reach: depth 11
response: depth 16
order: depth 16
owner: depth 14

[engines]
deny: smtbmc bitwuzla
reach: smtbmc bitwuzla
response: abc bmc3
order: abc bmc3
owner: abc bmc3

[script]
deny: read_slang -f rtl/arn_firewall.f -f formal/arn_formal.f formal/arn_formal_deny.sv --top arn_formal_deny
reach: read_slang -f rtl/arn_firewall.f -f formal/arn_formal.f formal/arn_formal_deny.sv --top arn_formal_deny
response: read_slang -f rtl/arn_firewall.f -f formal/arn_formal.f formal/arn_formal_response.sv --top arn_formal_response
order: read_slang -f rtl/arn_firewall.f -f formal/arn_formal.f formal/arn_formal_order.sv --top arn_formal_order
owner: read_slang -f rtl/arn_firewall.f -f formal/arn_formal.f formal/arn_formal_owner.sv formal/arn_formal_owner_check.sv --top arn_formal_owner
prep
deny: memory_map
reach: memory_map

[files]
rtl rtl
formal dv/formal
