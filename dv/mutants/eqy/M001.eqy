# top: hc_ftq_masked
# sources: dv/mutants/eqy/hc_ram_1r1w.v dv/mutants/eqy/hc_ftq_masked.v
# sources: rtl/core/hc_ftq_fetch.v rtl/core/hc_ftq_first_free.v
# refute: train_valid_q     <= 1'b0; ==> train_valid_q     <= 1'b1;

# Training valid and cut valid stay out of the matching, so both registers
# land in the train_view partition and are compared only through the mask.
[match hc_ftq_masked]
gold-nomatch u_ftq.train_cut_valid_q
gold-nomatch u_ftq.train_valid_q
gold-nomatch u_ftq.train_cut_valid_u2
gold-nomatch u_ftq.train_valid_u2
gold-nomatch raw_train_cut_valid
gold-nomatch raw_train_valid
gold-nomatch train_cut
gold-nomatch train_valid
gold-nomatch *_fields

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
