# A float word whose exponent is zero must act as a signed zero in the adder and the
# multiplier, whatever its fraction. Gold ties the fraction to zero, gate to one.
[gold]
read_verilog -Irtl/include rtl/solver/ayb_fp_norm.v rtl/solver/ayb_fp_add.v rtl/solver/ayb_fp_mul.v dv/mutants/mutants_zero_operand.v
chparam -set FRACTION 0 mutants_zero_operand
prep -flatten -top mutants_zero_operand

[gate]
read_verilog -Irtl/include rtl/solver/ayb_fp_norm.v rtl/solver/ayb_fp_add.v rtl/solver/ayb_fp_mul.v dv/mutants/mutants_zero_operand.v
chparam -set FRACTION 1 mutants_zero_operand
prep -flatten -top mutants_zero_operand

# The tied operand differs by construction, and so do the multiplier's internal
# significands, which its zero flag then masks.
[match mutants_zero_operand]
gold-nomatch zero
gate-nomatch zero
gold-nomatch u_add_first.a
gate-nomatch u_add_first.a
gold-nomatch u_add_second.b
gate-nomatch u_add_second.b
gold-nomatch u_mul_first.*
gate-nomatch u_mul_first.*
gold-nomatch u_mul_second.*
gate-nomatch u_mul_second.*

[strategy sat]
use sat
depth 10
