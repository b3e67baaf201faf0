# AXI5 bridge proofs with eight tags and queues of two
# permit: No AR, AW or W beat for a request not issued as permitted
# bursts: Each permitted request gives its bursts in decision order, two with one ID at a page crossing
# drop: No data flit of a denied or malformed request reaches W
# reach: A trace of ten cycles finishes four requests, two from lane 1, a split one and a dropped flit, others send or drop the marked flit, and a refused write drops it

[tasks]
permit
bursts
drop
reach

[options]
permit: timeout 60
bursts: timeout 300
drop: timeout 60
reach: timeout 120
permit: mode prove
bursts: mode bmc
drop: mode prove
reach: mode cover
permit: depth 5
bursts: depth 10
drop: depth 5
reach: depth 10

[engines]
smtbmc bitwuzla

[script]
permit: read_slang -D BRIDGE_PERMIT -D BRIDGE_INVARIANTS -f rtl/arn_firewall.f formal/arn_formal_pkg.sv formal/arn_formal_bridge_pkg.sv formal/arn_formal_bridge_queue.sv formal/arn_formal_bridge.sv --top arn_formal_bridge
bursts: read_slang -D BRIDGE_BURSTS -f rtl/arn_firewall.f formal/arn_formal_pkg.sv formal/arn_formal_bridge_pkg.sv formal/arn_formal_bridge.sv --top arn_formal_bridge
drop: read_slang -D BRIDGE_DROP -D BRIDGE_INVARIANTS -f rtl/arn_firewall.f formal/arn_formal_pkg.sv formal/arn_formal_bridge_pkg.sv formal/arn_formal_bridge_queue.sv formal/arn_formal_bridge.sv --top arn_formal_bridge
reach: read_slang -D BRIDGE_REACH -f rtl/arn_firewall.f formal/arn_formal_pkg.sv formal/arn_formal_bridge_pkg.sv formal/arn_formal_bridge.sv --top arn_formal_bridge
prep -top arn_formal_bridge

[files]
rtl rtl
formal dv/formal
