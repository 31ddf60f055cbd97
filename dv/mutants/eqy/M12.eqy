# ============================================================================
# M12.eqy : reset value of the controller's room flag against bol_chest
# ============================================================================
# @GOLD@ and @GATE@ stand for the design and the mutant copy. The column,
# equalization, CIR, spread and unload modules and the RAM wrapper are the
# same on both sides and are cut out as black boxes. The asynchronous resets
# are modelled by async2sync, and both sides start from the state that reset
# leaves.

[gold]
read_slang --keep-hierarchy -I @GOLD@/rtl/include --top bol_chest -G MAX_FFT_LOG2=13 @GOLD_LIST:rtl/chest/chest.f@ @GOLD@/rtl/cell/bol_cell_class.v @GOLD@/rtl/common/bol_ram_sp.v @GOLD@/rtl/macros/fakeram7_2048x39.v @GOLD@/rtl/macros/fakeram7_256x32.v
hierarchy -top bol_chest
proc
delete bol_chest_col*/c:* bol_chest_eq*/c:* bol_chest_cir*/c:* bol_chest_spread*/c:* bol_chest_unload*/c:* bol_ram_sp*/c:*
sim -clock clk -resetn rst_n -rstlen 3 -n 3 -zinit -w
blackbox bol_chest_col* bol_chest_eq* bol_chest_cir* bol_chest_spread* bol_chest_unload* bol_ram_sp*
hierarchy -top bol_chest
flatten
prep -top bol_chest
async2sync

[gate]
read_slang --keep-hierarchy -I @GATE@/rtl/include --top bol_chest -G MAX_FFT_LOG2=13 @GATE_LIST:rtl/chest/chest.f@ @GATE@/rtl/cell/bol_cell_class.v @GATE@/rtl/common/bol_ram_sp.v @GATE@/rtl/macros/fakeram7_2048x39.v @GATE@/rtl/macros/fakeram7_256x32.v
hierarchy -top bol_chest
proc
delete bol_chest_col*/c:* bol_chest_eq*/c:* bol_chest_cir*/c:* bol_chest_spread*/c:* bol_chest_unload*/c:* bol_ram_sp*/c:*
sim -clock clk -resetn rst_n -rstlen 3 -n 3 -zinit -w
blackbox bol_chest_col* bol_chest_eq* bol_chest_cir* bol_chest_spread* bol_chest_unload* bol_ram_sp*
hierarchy -top bol_chest
flatten
prep -top bol_chest
async2sync

# The mutated flag is left to the proof, and the reciprocal unit, whose
# ready flag gates it, forms one partition with the room port.
[match *]
gold-nomatch u_ctrl.dat_room
gold-nomatch ctrl_room

[collect *]
group /(u_recip\..*)|(recip_ready)|(dat_room)/

# Logic that is the same on both sides needs no unrolling. The partition of
# the room port takes three steps.
[strategy flat]
use sat
depth 1
noapply bol_chest.u_recip.cfg_banks

[strategy room]
use sat
depth 3
apply bol_chest.u_recip.cfg_banks
