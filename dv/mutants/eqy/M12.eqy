# ============================================================================
# M12.eqy : reset value of the controller's room flag against the unit
# ============================================================================
# @GOLD@ and @GATE@ stand for the design and the mutant copy. Every block
# other than the controller and the reciprocal table is the same on both
# sides and is cut out as a black box. The asynchronous resets are modelled
# by async2sync.

[gold]
read_slang --keep-hierarchy -I @GOLD@/rtl/include --top bol_chest -G MAX_FFT_LOG2=13 @GOLD_LIST:rtl/chest/chest.f@ @GOLD@/rtl/cell/bol_cell_class.v @GOLD@/rtl/common/bol_ram_sp.v @GOLD@/rtl/macros/fakeram7_2048x39.v @GOLD@/rtl/macros/fakeram7_256x32.v
hierarchy -top bol_chest
blackbox bol_chest_unload* bol_chest_col* bol_chest_rot* bol_chest_turn* bol_chest_eq* bol_chest_spread* bol_chest_cir* bol_cell_class* bol_ram_sp*
hierarchy -top bol_chest
flatten
prep -top bol_chest
async2sync

[gate]
read_slang --keep-hierarchy -I @GATE@/rtl/include --top bol_chest -G MAX_FFT_LOG2=13 @GATE_LIST:rtl/chest/chest.f@ @GATE@/rtl/cell/bol_cell_class.v @GATE@/rtl/common/bol_ram_sp.v @GATE@/rtl/macros/fakeram7_2048x39.v @GATE@/rtl/macros/fakeram7_256x32.v
hierarchy -top bol_chest
blackbox bol_chest_unload* bol_chest_col* bol_chest_rot* bol_chest_turn* bol_chest_eq* bol_chest_spread* bol_chest_cir* bol_cell_class* bol_ram_sp*
hierarchy -top bol_chest
flatten
prep -top bol_chest
async2sync

# the mutated register, the net it drives and the reciprocal ready flag that
# masks it are left to the proof
[match *]
gold-nomatch u_ctrl.dat_room
gold-nomatch ctrl_room
gold-nomatch u_recip.recip_ready
gold-nomatch recip_ready

[strategy simple]
use sat
depth 3

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
