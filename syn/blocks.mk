# Blocks of the layout. A block is laid out from its own file list
# (rtl/<block>.f) unless PNR_LIST_<block> names another, and
# PNR_PARAMS_<block> gives parameters of its top as name=value words.
PNR_ALL_BLOCKS := mt_enc mt_rec mt_reg mt_sched mt_out mt_oec mt_sbuf \
	mt_cnu mt_shf mt_synd mt_lseq mt_det_engine mt_det_write mt_det_llr \
	mt_det_delay mt_det_fetch mt_dec_queue mt_lms

# The decoder (some 270,000 cells) and the detector (some 1.5 million) are laid
# out unit by unit, from the file list of their parent. Every other block is
# laid out whole at its shipped parameters.
PNR_LIST_mt_cnu := rtl/mt_dec.f
PNR_LIST_mt_shf := rtl/mt_dec.f
PNR_LIST_mt_synd := rtl/mt_dec.f
PNR_LIST_mt_lseq := rtl/mt_dec.f
PNR_LIST_mt_dec_queue := rtl/mt_dec.f
PNR_LIST_mt_det_engine := rtl/mt_det.f
PNR_LIST_mt_det_write := rtl/mt_det.f
PNR_LIST_mt_det_llr := rtl/mt_det.f
PNR_LIST_mt_det_delay := rtl/mt_det.f
PNR_LIST_mt_det_fetch := rtl/mt_det.f

# The delay line is laid out at its largest instance, the 14-bit metric delay
# of seven stages in mt_det_llr.
PNR_PARAMS_mt_det_delay := WIDTH=14 DEPTH=7

# The decoder's queue is laid out at its largest instance, the LLR write queue
# of three stages in mt_lseq_ul.
PNR_PARAMS_mt_dec_queue := WIDTH=1611 STAGES=3

# Parents laid out with their units as abstracts, by make pnr-parents and not
# in the release list, since the decoder and the detector are released unit by
# unit. PNR_MACROS_<parent> names the units that the parent places as macros,
# each from its own layout in the same build folder, which must be run first.
# The parent's synthesis and equivalence proof keep those units as black boxes.
PNR_PARENTS := mt_dec mt_det
PNR_MACROS_mt_dec := mt_lseq mt_shf mt_cnu mt_synd

# The detector places its 16 engines as abstracts of one layout. The fetch and
# write units, the sequencer, the engines' configuration copies and the elastic
# buffers are laid out flat in it.
PNR_MACROS_mt_det := mt_det_engine
PNR_MACRO_UNITS := $(sort $(foreach parent,$(PNR_PARENTS),$(PNR_MACROS_$(parent))))

# Units with a clock gate at their clock input, each with the input port that
# drives the gate's enable. The sign-off reports the setup and hold checks of
# every gate's enable at both corners and the unit's idle power with the gate
# open and closed, and the layout report fails such a unit without them.
PNR_CLOCK_ENABLE_mt_det_engine := clock_en
PNR_GATED_UNITS := $(strip $(foreach block,$(PNR_ALL_BLOCKS) $(PNR_PARENTS),$(if $(PNR_CLOCK_ENABLE_$(block)),$(block))))
