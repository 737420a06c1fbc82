# bsn_arb_2class: grants and turn against a reference run count, and the RUN bound of the low
# class, with the run held over idle low-class cycles (hold) and broken by them (idle).
[tasks]
r1_hold
r4_hold
r3_idle
r4_idle

[options]
mode prove

[engines]
abc pdr

[script]
r1_hold: read_slang bsn_arb_2class.sv bsn_arb_2class_formal.sv --top bsn_arb_2class_formal -G RUN=1 -G LO_IDLE_CLEARS=0
r4_hold: read_slang bsn_arb_2class.sv bsn_arb_2class_formal.sv --top bsn_arb_2class_formal -G RUN=4 -G LO_IDLE_CLEARS=0
r3_idle: read_slang bsn_arb_2class.sv bsn_arb_2class_formal.sv --top bsn_arb_2class_formal -G RUN=3 -G LO_IDLE_CLEARS=1
r4_idle: read_slang bsn_arb_2class.sv bsn_arb_2class_formal.sv --top bsn_arb_2class_formal -G RUN=4 -G LO_IDLE_CLEARS=1
prep -top bsn_arb_2class_formal

[files]
../../../rtl/common/bsn_arb_2class.sv
bsn_arb_2class_formal.sv
