# Rate regulator proof: arn_rate_regulator alone at 2 regulators
# regulator: Every level stays within 0 and its burst, lane B is never accepted on a level that lane A's cost emptied, and every outstanding count equals its accepts less its retires without wrapping
# reach: A pair empties a level exactly, lane B is refused on the level lane A's cost used, BURST is lowered under an accepted pair, and two accepts meet two retires

[tasks]
regulator
reach

[options]
regulator: mode prove
regulator: depth 1
reach: mode cover
reach: depth 8
regulator: timeout 60
reach: timeout 60

[engines]
smtbmc bitwuzla

[script]
regulator: read_slang -f rtl/arn_firewall.f formal/arn_formal_regulator.sv --top arn_formal_regulator
reach: read_slang -D FORMAL_REACH -f rtl/arn_firewall.f formal/arn_formal_regulator.sv --top arn_formal_regulator
prep -top arn_formal_regulator

[files]
rtl rtl
formal dv/formal
