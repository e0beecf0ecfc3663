# the four-requester load-store port at full rate, original against mutated
[gold]
read_slang -G Requesters=4 -G Occupancy=1 gold/rtl/orw_pkg.sv gold/rtl/orw_port_arb_port.sv --top orw_port_arb_port
prep -top orw_port_arb_port

[gate]
read_slang -G Requesters=4 -G Occupancy=1 gate/rtl/orw_pkg.sv gate/rtl/orw_port_arb_port.sv --top orw_port_arb_port
prep -top orw_port_arb_port

# the enable and next value of the reservation table are compared only through the register
[match orw_port_arb_port]
gold-nomatch accept
gate-nomatch accept
gold-nomatch table_next
gate-nomatch table_next

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla

# The payload is a wide or of the requests, on which the four-state check does not finish, so it
# is proved over two-state values.
[strategy two_state]
use sby
pin orw_port_arb_port.port_payload
depth 1
engine smtbmc bitwuzla
xprop off
