# ============================================================================
# M12.ys : reset value of the controller's room flag, by sequential proof
# ============================================================================
# @GOLD@ and @GATE@ stand for the design and the mutant copy. Both sides read
# bol_chest at MAX_FFT_LOG2 = 13 with the column, equalization, CIR, spread,
# unload and centre-carrier modules and the RAM wrapper cut out. The inputs of
# those blocks become outputs that must agree, and their outputs become inputs
# that both sides share. The start state is that of a simulation that holds
# rst_n low for all its cycles, so the mutated reset value is in it, and a
# register left undefined starts at zero on both sides. The proof has three steps:
#   1. With rst_n held high the two sides are the same logic, so once every
#      register agrees they agree for ever (equivalence by induction).
#   2. From the state that reset leaves, every port agrees in the first
#      cycle, and after one clock with rst_n high every register agrees.
#   3. While rst_n is low every port agrees, and reset leaves the state of
#      step 2.

read_slang --keep-hierarchy -I @GOLD@/rtl/include --top bol_chest -G MAX_FFT_LOG2=13 @GOLD_LIST:rtl/chest/chest.f@ @GOLD@/rtl/cell/bol_cell_class.v @GOLD@/rtl/common/bol_ram_sp.v @GOLD@/rtl/macros/fakeram7_2048x39.v @GOLD@/rtl/macros/fakeram7_256x32.v
hierarchy -top bol_chest
proc
delete bol_chest_col*/c:* bol_chest_eq*/c:* bol_chest_cir*/c:* bol_chest_spread*/c:* bol_chest_unload*/c:* bol_chest_centre*/c:* bol_ram_sp*/c:*
sim -clock clk -resetn rst_n -rstlen 4 -n 3 -zinit -w
setundef -zero -init
blackbox bol_chest_col* bol_chest_eq* bol_chest_cir* bol_chest_spread* bol_chest_unload* bol_chest_centre* bol_ram_sp*
hierarchy -top bol_chest
flatten
prep -top bol_chest
async2sync
select -set boxes t:bol_*
expose @boxes %ci1 w:* %i
expose -input @boxes %co1 w:* %i
delete @boxes
opt_clean
rename bol_chest gold
design -stash gold

read_slang --keep-hierarchy -I @GATE@/rtl/include --top bol_chest -G MAX_FFT_LOG2=13 @GATE_LIST:rtl/chest/chest.f@ @GATE@/rtl/cell/bol_cell_class.v @GATE@/rtl/common/bol_ram_sp.v @GATE@/rtl/macros/fakeram7_2048x39.v @GATE@/rtl/macros/fakeram7_256x32.v
hierarchy -top bol_chest
proc
delete bol_chest_col*/c:* bol_chest_eq*/c:* bol_chest_cir*/c:* bol_chest_spread*/c:* bol_chest_unload*/c:* bol_chest_centre*/c:* bol_ram_sp*/c:*
sim -clock clk -resetn rst_n -rstlen 4 -n 3 -zinit -w
setundef -zero -init
blackbox bol_chest_col* bol_chest_eq* bol_chest_cir* bol_chest_spread* bol_chest_unload* bol_chest_centre* bol_ram_sp*
hierarchy -top bol_chest
flatten
prep -top bol_chest
async2sync
select -set boxes t:bol_*
expose @boxes %ci1 w:* %i
expose -input @boxes %co1 w:* %i
delete @boxes
opt_clean
rename bol_chest gate
design -stash gate

# ----------------------------------------------------------------------------
# Step 3: ports while reset is asserted
# ----------------------------------------------------------------------------
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter
hierarchy -top miter
sat -verify -prove-asserts -set-def-inputs -set in_rst_n 0 -set-init-undef -seq 1 miter
design -reset

# ----------------------------------------------------------------------------
# Step 2: ports in the first cycle after reset, registers after one clock
# ----------------------------------------------------------------------------
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter
hierarchy -top miter
sat -verify -prove-asserts -set-def-inputs -set in_rst_n 1 -seq 1 miter
design -reset

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
expose -dff gold gate
miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter
hierarchy -top miter
sat -verify -prove-asserts -set-def-inputs -set in_rst_n 1 -seq 2 -prove-skip 1 miter
design -reset

# ----------------------------------------------------------------------------
# Step 1: with rst_n high, agreement is kept
# ----------------------------------------------------------------------------
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
cd gold
delete -port w:rst_n
connect -set rst_n 1'b1
cd ..
cd gate
delete -port w:rst_n
connect -set rst_n 1'b1
cd ..
opt_expr
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 1
equiv_induct -seq 1
equiv_status -assert

log sequential proof passed
