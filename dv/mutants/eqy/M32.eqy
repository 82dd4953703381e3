# M32 against the unmutated key front end

# Read the unit from both trees, gold/ being the unmutated one. The slot
# register and the delay lines hold no credit logic and are left as boxes.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy -I gold/rtl gold/rtl/cay_acl_pkg.sv gold/rtl/cay_key_frontend.sv gold/rtl/cay_slot_reg.sv gold/rtl/cay_delay_line.sv gold/rtl/cay_clock_gate.sv --blackboxed-module cay_slot_reg --blackboxed-module cay_delay_line --top cay_key_frontend

[gate]
read_slang -D SYNTHESIS --keep-hierarchy -I rtl rtl/cay_acl_pkg.sv rtl/cay_key_frontend.sv rtl/cay_slot_reg.sv rtl/cay_delay_line.sv rtl/cay_clock_gate.sv --blackboxed-module cay_slot_reg --blackboxed-module cay_delay_line --top cay_key_frontend

# Turn the asynchronous resets into logic. The fault changes a constant of
# the credit count only, so flops are matched by name.
[script]
prep -top cay_key_frontend
async2sync

[strategy sat]
use sat
depth 10
