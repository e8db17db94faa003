# The readout block's proofs, <sby file>.<task> under formal/readout/ (formal/readout/README.md);
# formal-slow ones take minutes each.
readout_FORMAL_PROOFS := write_pointer.ring8 write_pointer.ring16 write_pointer.cover8 \
  desc_fifo.ring8 desc_fifo.ring16 desc_fifo.reduced out_hold.ring8 out_hold.reduced \
  word_count.ring8 word_count.ring16 word_count.reduced word_count.cover8
readout_FORMAL_SLOW_PROOFS := write_pointer.ring8_pdr word_count.ring16_pdr
