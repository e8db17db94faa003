# Formal proofs of the readout block

SymbiYosys proofs of the four control properties that doc/readout.rst's verification plan names,
written from the specification. `make formal` runs the proofs of the first table with the other
blocks' (one line each, then `N passed, N failed`; anything but PASS fails, an undecided proof
(UNKNOWN) or a time-out included); `make formal-slow` runs the second table;
`make formal-run-readout/<proof>` runs one. Each proof builds into `build/formal/readout/<proof>/`.

Every proof is complete: k-induction (smtbmc, `mode prove`) or IC3 (`abc pdr`), never a bounded
check alone; the `cover8` tasks are reachability runs (`mode cover`) next to them. The design is read
with `read_slang` from `rtl/opah_readout.f` plus the harness; the RAM is the flop array at every
size used here, so the macro model is not read.

Every harness instantiates the **whole block**, `opah_readout`, and leaves **every input pin free in
every cycle**, `rst_n` included (reset in the middle of a run is allowed): the specification puts no
condition on the inputs, so the environment is not constrained at all. The first proof step is
forced into reset; the design's own flops start unconstrained, so the base case shows that reset
clears them; asynchronous resets are modelled by sby's `async2sync` (a reset takes effect in the
cycle it is low). A proof step has one value of `rst_n` for the whole clock, so a low `rst_n` is
also low at the edge that ends its cycle: a pulse of `rst_n` that falls and rises between two
edges, which the specification allows, cannot be expressed here. The harness assertions that read
`rst_n` (out_hold's hold, idle and quiet rules; word_count's counter and its gates; the records of
write_pointer and desc_fifo, cleared by `rst_n`) are exact for that model, where every reset is
seen at an edge. Such a pulse is run by the top bench (case `reset_pulse`) with every checker
bound. Each harness keeps its own record of what the specification says the block holds,
built from the pins and the specification's rules, and asserts one expression per assertion
(immediate assertions, no `|->` or `##`).

## Parameter sets

| name | DATA_W | BUF_SAMPLES | PRE_MAX | POST_MAX | MAX_EVENT | DESC_DEPTH | COUNT_W | TIME_W |
|---|---|---|---|---|---|---|---|---|
| ring8 | 2 | 8 | 1 | 2 | 4 | 2 | 1 | 33 |
| ring16 | 2 | 16 | 3 | 4 | 8 | 4 | 1 | 33 |
| reduced (the specification's) | 8 | 64 | 7 | 15 | 32 | 4 | 4 | 48 |

ring8 and ring16 keep every constraint of the specification (BUF_SAMPLES >= 2 x MAX_EVENT, MAX_EVENT
>= PRE_MAX + 1 + POST_MAX, so one event can be read while the next fills and the ring can fill with
two events on the stream). DATA_W and TIME_W are at their minimum there: no property reads a sample
value or a stamp. COUNT_W bears on no property.

## Proofs in `make formal`

Times are wall-clock seconds of the last run, `make formal BLOCKS=readout FORMAL_JOBS=2` (two
proofs at a time) on 8 cores that other builds kept at a load of about 20; the whole list took
51 s. In an earlier run at a load of 28, write_pointer.ring16 took 81 s, the longest.

| proof | unit, parameters | property | depth, engine | time | result | planted faults that fail it |
|---|---|---|---|---|---|---|
| write_pointer.ring8 | opah_readout, ring8 | **The write pointer never enters an unread event** (`a_wp_never_enters_unread`): no sample is written at a ring address that an unread event holds, each unread event taken as its start S = n - min(PRE, history) (from the harness's own history and captured PRE) and every sample written while it was open, unread from the clock after it opens until the clock after its last word is taken on the pins. With it: a valid sample is written exactly when the ring is not full, used = W - a of the oldest unread event (`a_write_unless_full`); W counts the writes (`a_wp_counts_writes`); the RAM is written only with the odd sample, at the word of W (`a_ram_write_word`, `a_ram_write_addr`); an event opens exactly on the accept rule, FIFO not full and free >= POST + 1 from the state at the start of the clock (`a_accept_rule`); the pushed descriptor is the extent protected, start and length (`a_push_start`, `a_push_length`); the open event stays below MAX_EVENT samples; no push into a full FIFO, no header from an empty one, at most two events on the stream | 1, smtbmc bitwuzla, with lemmas | 4 | PASS | W1-W8 (UNKNOWN) |
| write_pointer.ring16 | opah_readout, ring16 | as above | 1, smtbmc bitwuzla, with lemmas | 46 | PASS | W1-W8 (UNKNOWN) |
| write_pointer.cover8 | opah_readout, ring8 | reached: a write that fills the ring; a sample lost to a full ring with one and with two events on the stream; a full FIFO; the release of the older of two events on the stream; a trigger dropped for space; an event whose pre part lies in an unread event; a flush with events on the stream and in the FIFO; W wrapping with an event on the stream | cover, 24, smtbmc yices | 5 | PASS | |
| desc_fifo.ring8 | opah_readout, ring8 | **The descriptor FIFO never overflows or underflows**: no push while full (`a_fifo_no_overflow`), no pop while empty (`a_fifo_no_underflow`), neither in a flush clock; the count within 0 .. DESC_DEPTH, agreeing with full and empty, and equal to the harness's count of the pushes less the pops requested since the last reset or flush (a request the FIFO would refuse shows); the FIFO's flush is the pin of the clock before; the head is the oldest descriptor pushed and not popped, all fields | abc pdr | 11 | PASS | F1-F7 (FAIL) |
| desc_fifo.ring16 | opah_readout, ring16 | as above | 1, smtbmc bitwuzla, with lemmas | 3 | PASS | F1-F7 (UNKNOWN) |
| desc_fifo.reduced | opah_readout, reduced | as above | 1, smtbmc bitwuzla, with lemmas | 3 | PASS | F1-F7 (UNKNOWN) |
| out_hold.ring8 | opah_readout, ring8, pins only | **out_valid, out_data and out_last hold until the word is taken**: a word on the pins not taken at an edge is there, unchanged, in the next cycle unless rst_n is low (`a_out_hold_until_taken`, `a_out_data_hold`, `a_out_last_hold`); while out_valid is low out_data and out_last keep the last word taken (`a_out_data_idle`, `a_out_last_idle`); the stream pins are 0 while rst_n is low and up to the first cycle out of reset, r+1 in the specification's reset table (`a_out_quiet_in_reset`) | abc pdr | 3 | PASS | H1-H4 (FAIL) |
| out_hold.reduced | opah_readout, reduced, pins only | as above | 3, smtbmc yices | 3 | PASS | H1-H4 (UNKNOWN) |
| word_count.ring8 | opah_readout, ring8, pins only | **Every event read has exactly the words its header announces**: a counter of the words taken since the header; the first word after reset and after each last word is a header (marker 4'hA, bits 17:11 zero, 1 <= L <= MAX_EVENT) and out_last is high on word 3 + ceil(L/2) - 1 of the event and on no other (`a_event_word_count`) | abc pdr | 11 | PASS | C1-C4 (FAIL) |
| word_count.ring16 | opah_readout, ring16, pins only | as above | 1, smtbmc bitwuzla, with lemmas | 3 | PASS | C1-C4 (UNKNOWN) |
| word_count.reduced | opah_readout, reduced, pins only | as above | 1, smtbmc bitwuzla, with lemmas | 2 | PASS | C1-C4 (UNKNOWN) |
| word_count.cover8 | opah_readout, ring8 | reached: events of odd and of even length and of MAX_EVENT samples taken whole, a header right after a last word taken, a last word held on the pins, a reset with an event part-read | cover, 30, smtbmc yices | 5 | PASS | |

## Slow proofs (`make formal-slow`)

The same properties without the lemmas, so that no invariant about the design's internals is needed
for them to hold: abc pdr finds its own.

| proof | unit, parameters | property | depth, engine | time | result | planted faults that fail it |
|---|---|---|---|---|---|---|
| write_pointer.ring8_pdr | opah_readout, ring8 | as write_pointer.ring8, no lemmas | abc pdr | 285 | PASS | W1-W8 (FAIL) |
| word_count.ring16_pdr | opah_readout, ring16, pins only | as word_count.ring16, no lemmas | abc pdr | 154 | PASS | C1-C4 (FAIL) |

Both slow proofs ran together (`make formal-slow BLOCKS=readout FORMAL_JOBS=2`) at a load of about
25; each has a time-out of 1,100 s (an earlier run at a load of 28 took 350 s for each).

Not in either list: write_pointer at the specification's reduced set (BUF_SAMPLES 64) was tried with
k-induction and its lemmas and stopped after 15 minutes without an answer; desc_fifo.ring16 under
abc pdr without lemmas did not finish in 10 minutes once the head-order check was in.

## Lemmas and the internal names they read

A k-induction proof of depth 1 checks each property against every state that satisfies all
assertions in the step before, reachable or not; the lemmas are further assertions, proven with the
properties (never assumed), that rule out the unreachable states. They are under `LEMMAS` (default
on); the abc pdr tasks build without them. The properties themselves read internal names only where
the property is about an internal event:

- write_pointer, properties: the writer's sample write (`writer_window_write_s1`), write pointer
  (`u_writer.writer_wr_ptr_q`) and RAM write port (`writer_ram_wr_en`, `writer_ram_wr_addr`); the
  window tracker's open (`u_window.window_opening`) and push (`window_fifo_push_s1`,
  `window_fifo_desc_s1`); the header issue (`seq_fifo_pop`). The record follows these events and
  checks each against the specification's rule; the release comes from the pins.
  Lemmas: the reset synchronizer's flops, slot s1 (`u_input_stage.in_input_valid_s1`,
  `in_input_trig_s1`, `input_all_flush_s1`), the settings unit's registers, the writer's history
  (`writer_window_pre_len`, `writer_window_pre_start`), the window tracker's open event
  (`window_open_q`, `window_start_q`, `window_length_q`, `window_room_q`, `window_remain_q`), the FIFO's
  pointers and entries (`u_desc_fifo.write_ptr_q`, `read_ptr_q`, `entries_q[].start`, `.length`), the
  sequencer's protected and pending starts, state, output queue and data stage flags
  (`protect_valid_q`, `protect_start_q`, `pending_valid_q`, `pending_start_q`, `seq_state_q`,
  `queue_tail_valid_q`, `queue_tail_last_q`, `issue_valid_s1`, `issue_last_s1`): the record equals
  the design's own copy, every unread event lies in order within [a, W), and the events on the
  stream are one per last word in flight or being issued.
- desc_fifo, properties: the FIFO's ports inside the block (`window_fifo_push_s1`,
  `window_fifo_desc_s1`, `seq_fifo_pop`, `input_all_flush_s1`, `fifo_full`, `fifo_empty`,
  `fifo_count`, `fifo_head_desc`). Lemmas: the reset synchronizer, slot s1, `u_window.window_open_q`
  (never with a full FIFO), the FIFO's `read_ptr_q` and `entries_q`.
- out_hold: pins only, no lemmas.
- word_count, properties: pins only. Lemmas: the sequencer's state (its `seq_state_e` order: idle,
  stamp high, stamp low, samples), `event_words_left_q`, the data stage (`issue_valid_s1`,
  `issue_sample_s1`, `issue_last_s1`, `issue_word_s1`) and the queue's second entry
  (`queue_tail_valid_q`, `queue_tail_last_q`, `queue_tail_data_q`): each word in flight continues the
  event on the pins and the words still to issue are the rest of the newest; and the lengths on the
  write side (settings, open event, FIFO entries) within 1 .. MAX_EVENT.

A renamed internal signal makes a proof fail at elaboration, never pass.

## Planted faults

Each fault is one changed line in a copy of rtl/ (not in the repository); each was run on every
task of its proof, and every one of them ended other than PASS. abc pdr gives a counterexample trace
(FAIL); a depth-1 k-induction ends UNKNOWN (its base case covers only the reset step, and the fault
breaks a property or lemma in the induction step), which `make formal` counts as a failure. The
assertions named are the ones abc pdr reported failing at the end of its counterexample; "alone" is
a run of abc pdr with every other assertion of the harness removed, which shows that the
no-overwrite assertion catches the fault by itself. For W1-W8, "pdr" is write_pointer.ring8_pdr and
ring8, ring16 the k-induction tasks.

| fault | file | change | result | assertion failed |
|---|---|---|---|---|
| W1 | opah_readout_writer.sv | `writer_sample_write` without `& ~writer_ring_full`: a valid sample written also into a full ring | FAIL pdr, UNKNOWN ring8, ring16 | `a_wp_never_enters_unread`, `a_write_unless_full`; alone: `a_wp_never_enters_unread` |
| W2 | opah_readout_sequencer.sv | the protected start set to `fifo_head_desc.start + 1` | FAIL pdr, UNKNOWN ring8, ring16 | `a_accept_rule`, `a_write_unless_full`; alone: `a_wp_never_enters_unread` |
| W3 | opah_readout_sequencer.sv | release on `out_valid & out_last` (last word on the pins, not taken) | FAIL pdr, UNKNOWN ring8, ring16 | `a_accept_rule`; alone: `a_wp_never_enters_unread` |
| W4 | opah_readout_settings.sv | free-space limit without `- POST` | FAIL pdr, UNKNOWN ring8, ring16 | `a_accept_rule` (the event is accepted without room and closes truncated; alone, no overwrite was found in 600 s, as expected) |
| W5 | opah_readout_sequencer.sv | at a release the pending event is not protected (`protect_valid_next = 1'b0`) | FAIL pdr, UNKNOWN ring8, ring16 | `a_accept_rule`; alone: `a_wp_never_enters_unread` |
| W6 | opah_readout_writer.sv | free space never bounded by the event on the stream (`if (1'b0)`) | FAIL pdr, UNKNOWN ring8, ring16 | `a_accept_rule`; alone: `a_wp_never_enters_unread` |
| W7 | opah_readout_writer.sv | saturated history start advances by 2 | FAIL pdr, UNKNOWN ring8, ring16 | `a_push_start`; alone: `a_wp_never_enters_unread` |
| W8 | opah_readout_writer.sv | RAM written on every sample, not only the odd one | FAIL pdr, UNKNOWN ring8, ring16 | `a_ram_write_word` |
| F1 | opah_readout_window.sv | accept without `~fifo_full` | FAIL ring8, UNKNOWN ring16, reduced | `a_fifo_no_overflow` |
| F2 | opah_readout_sequencer.sv | header issue without `~fifo_empty` | FAIL ring8, UNKNOWN ring16, reduced | `a_fifo_no_underflow` |
| F3 | opah_readout_desc_fifo.sv | full at DESC_DEPTH - 1 | FAIL ring8, UNKNOWN ring16, reduced | `a_fifo_full_flag` |
| F4 | opah_readout_desc_fifo.sv | a flush keeps the read pointer | FAIL ring8, UNKNOWN ring16, reduced | `a_fifo_count_range`, `a_fifo_count_tracks` |
| F5 | opah_readout_sequencer.sv | header issue without `~input_seq_flush_s1` | FAIL ring8, UNKNOWN ring16, reduced | `a_fifo_no_pop_in_flush` |
| F6 | opah_readout_desc_fifo.sv | the slot behind the tail written also when full | FAIL ring8, UNKNOWN ring16, reduced | `a_fifo_head_order` |
| F7 | opah_readout_desc_fifo.sv | head read from the entry after the read pointer | FAIL ring8, UNKNOWN ring16, reduced | `a_fifo_head_order` |
| H1 | opah_readout_sequencer.sv | `head_free = 1'b1` | FAIL ring8, UNKNOWN reduced | `a_out_hold_until_taken` |
| H2 | opah_readout_sequencer.sv | out_valid register loads every clock | FAIL ring8, UNKNOWN reduced | `a_out_hold_until_taken` |
| H3 | opah_readout_sequencer.sv | out_data and out_last load on `head_free`, not `head_load` | FAIL ring8, UNKNOWN reduced | `a_out_data_idle` |
| H4 | opah_readout_sequencer.sv | `head_free` also when the second entry is full | FAIL ring8, UNKNOWN reduced | `a_out_data_hold` |
| C1 | opah_readout_sequencer.sv | sample words floor(L/2) | FAIL ring8, UNKNOWN ring16, reduced | `a_event_word_count` |
| C2 | opah_readout_sequencer.sv | last sample word at two words left | FAIL ring8, UNKNOWN ring16, reduced | `a_event_word_count` |
| C3 | opah_readout_sequencer.sv | last flag from `sample_last` on any issue | FAIL ring8, UNKNOWN ring16, reduced | `a_event_word_count` |
| C4 | opah_readout_sequencer.sv | the queue's second entry drops the last flag | FAIL ring8, UNKNOWN ring16, reduced | `a_event_word_count` |

Two more faults are equivalent: with them in place the properties still hold, abc pdr proves them.

- W9, opah_readout_writer.sv: the free-space check ignores the FIFO head (`else if (!fifo_empty)`
  made `else if (1'b0)`). write_pointer.ring8_pdr passes (530 s); the depth-1 k-induction tasks end
  UNKNOWN, their lemmas being too weak to show it. With the stream empty the output queue is empty
  too, so the head's header issues in the clock the descriptor becomes the head (or a flush clears
  it, and a flush clock writes no sample); and that event alone spans at most MAX_EVENT samples.
  So the FIFO head never bounds a write: the branch is redundant. The matching cover point (a sample
  lost with the FIFO head as the oldest unread event) was never reached in 40 steps and was dropped.
- C5, opah_readout_sequencer.sv: `enqueue_to_tail = enqueue_valid & ~head_free` (the word in the
  data stage lost when the head is taken while the second entry is full). word_count passes on all
  three tasks: by the issue rule at most two words are committed, so that case never arises.

## Concurrent SVA twins (run by the Verilator benches)

| property | proof | twin | differences |
|---|---|---|---|
| write pointer never enters an unread event | write_pointer | `a_wp_never_enters_unread`, `a_no_write_when_full`, `a_lost_only_when_full`, `a_wp_counts_writes`, `a_ram_write_on_odd`, `a_ram_write_address` in tests/readout/checkers/opah_readout_writer_checker.sv | The checker takes each event's start from the design (the writer's history start at the open, the window tracker's pushed start) and checks only that it is at most PRE behind W; the proof computes S = n - min(PRE, history) itself and checks the pushed start and length against it. So a start later than the specification's (fault W7) passes the checker's bookkeeping, by reading it (not run); the top bench's comparison with the model would see the event's samples. The checker bounds used = W - a of the oldest event only; the proof checks every write against every unread event's extent. The proof also checks the accept rule; the checker does not. Both release on the pins' last word taken. |
| FIFO never overflows or underflows | desc_fifo | `a_fifo_no_overflow`, `a_fifo_no_underflow`, `a_fifo_count_range`, `a_fifo_count_tracks`, `a_fifo_flush_empties`, `a_fifo_head_order` in tests/readout/checkers/opah_readout_desc_fifo_checker.sv | The same implications, range and head order. The checker's shadow count refuses a push into a full shadow as the FIFO does, so only `a_fifo_no_overflow` sees an overflow there; the proof's count follows the raw requests. The proof also forbids a push or a pop in a flush clock (a header issued in a flush clock passes `a_fifo_flush_empties`; the sequencer checker's `a_issue_header` forbids it) and checks that the FIFO's flush is the pin of the clock before. |
| out_valid, out_data and out_last hold until taken | out_hold | `a_out_hold_until_taken`, `a_out_hold_while_idle`, `a_outputs_quiet_in_reset` in tests/readout/checkers/opah_readout_checker.sv | The same hold rule. The checker's hold rule is disabled by the block's synchronized reset as well as by `rst_n`, for a pulse of `rst_n` between two edges that clears the stream with `rst_n` high at both (not expressible in the proof, see above). The checker's idle rule applies from the second cycle out of reset, the proof's whenever rst_n is high (the pins are 0 and stable before that); the checker's quiet rule covers every output pin, the proof's only the stream pins. |
| every event exactly the words its header announces | word_count | `a_event_word_count`, `a_header_marker` in tests/readout/checkers/opah_readout_checker.sv | The same counter and rule. The checker's counter restarts with the block's synchronized reset, the proof's with the rst_n pin; the two agree because no word is taken while the synchronizer holds the block in reset (lemma `l_reset` in word_count). |

## Limits of these proofs

- The properties are control properties: no proof reads a sample value or a stamp. That the samples
  read are the ones written (the combining register, the bypass, the alignment) is the top bench's.
- The window rules beyond the accept rule (the end E, retriggers, the MAX_EVENT cut, the ring-full
  close, truncated and short) are taken from the design: write_pointer follows the window tracker's
  close and checks that the descriptor pushed is the extent it protected, not that the close came at
  the right sample.
- The parameters are small: BUF_SAMPLES 8 and 16 for the write pointer, up to the specification's
  reduced set for the FIFO, the hold rule and the word count; nothing at the default sizes (the macro
  RAM).
