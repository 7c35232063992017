TPS decoder
===========

The TPS decoder (``msh_tps``) reads the TPS carriers of every tracked symbol from the carrier
stream, turns them into one differential bit per symbol, finds the frame in those bits and reports
the 68-bit TPS word with the frame position. It follows the fast decode of the reference thesis on
carrier-offset synchronization for DVB-T/H (section 2.3.1, TPS Decode), which keeps the previous
68 bits so that the word is known as soon as a sync word has been received. The decoder has two
stages. ``msh_tps_diff`` demodulates and combines the carriers, and ``msh_tps_decode`` keeps the
history, assembles and checks the word and tracks the frame. ``msh_tps_bch`` divides by the
programmed generator, once for the parity and once for the syndrome.

Ports
-----

=========================== ===== ====================== ============================================
port                        dir   type                   meaning
=========================== ===== ====================== ============================================
clk, rst_n                  in    logic                  carrier-side clock, core reset
cfg                         in    msh_cfg_t              ``tps_parity_poly``, ``tps_loss_count``
track_all_mode              in    msh_mode_e             FFT size for the window-move rotation
seq_all_carrier             in    msh_carrier_t          carrier (``flags.tps``, ``flags.prbs``, ``bin``)
seq_all_valid               in    pulse                  at most one per two clocks
seq_all_search              in    logic                  search walk, ignored
seq_all_tag                 in    msh_sym_tag_t          ``count`` and ``win_pos`` of the symbol
seq_all_sym_start, _sym_end in    pulse                  symbol framing
track_tps_start             in    pulse                  acquisition complete or lock lost, the
                                                         decoder restarts
track_tps_seed_valid        in    pulse                  one TPS carrier of the last search symbol
track_tps_seed_carrier      in    msh_carrier_t          its value, ``bin``, ``flags.prbs``,
                                                         ``flags.last`` on the last one
track_tps_seed_bit          in    logic                  differential bit of that symbol, with
                                                         ``flags.last``
pwr_tps_resume              in    pulse                  warm wake, first clock after reset
pwr_tps_word                in    [TPS_BITS-1:0]         retained word (``tps_reg_word`` at sleep)
pwr_tps_lock                in    logic                  retained lock
pwr_tps_frame_offset        in    [SYM_CNT_W-1:0]        retained ``tps_seq_frame_offset``
tps_track_lock              out   logic                  word decoded and frame known
tps_track_sync_loss         out   pulse                  sync lost for ``tps_loss_count`` frames
tps_seq_frame_valid         out   logic                  equal to the lock
tps_seq_frame_offset        out   [SYM_CNT_W-1:0]        superframe position = (count + offset) mod 272
tps_reg_word                out   [TPS_BITS-1:0]         bit i is s_i, s0 reads 0
tps_reg_sym_in_frame        out   [SYM_IN_FRAME_W-1:0]   position of the latest symbol in its frame
tps_reg_frame               out   [FRAME_W-1:0]          frame of the latest symbol, 0 to 3
tps_reg_lock                out   logic                  equal to ``tps_track_lock``
tps_reg_lock_event          out   pulse                  lock gained
tps_reg_syndrome            out   pulse                  a received codeword had a nonzero syndrome,
                                                         or a sync word was found false
tps_reg_change              out   pulse                  an information field changed
=========================== ===== ====================== ============================================

Frames are numbered 0 to 3 here, as in the frame-number field s23 s24 (s23 is the high bit). The
position outputs read 0 while the decoder is not locked, and after a warm wake until the first
symbol has ended.

Differential bits
-----------------

Every TPS carrier of symbol l is first multiplied by 1 - 2w, with w its PRBS bit (``flags.prbs``),
which is the absolute modulation the standard gives the carrier in the first symbol of a frame.
The product with the same carrier of symbol l-1 is then independent of w, because both symbols
carry the same factor. The previous value comes from a store of ``TPS_MAP_DEPTH`` entries (flops
behind ``msh_ram_sp``), read when the carrier arrives and overwritten one clock later. Before the
product it is rotated to the current window by e^{+j 2 pi bin (w_l - w_{l-1}) / N} (``msh_rotator``
with the difference w_{l-1} - w_l), because a window placed d samples later multiplies bin b by
e^{+j 2 pi b d / N}. The decoder rotates every carrier, also when the window did not move.

The real parts of current times conjugate previous are summed over the symbol, and a negative sum
gives the bit 1. The magnitude of the sum is the bit's reliability. The fast decode takes hard
decisions, so it is not used further. A symbol gives a bit only when the symbol before it was
tracked and its count is exactly one less. A dropped symbol therefore restarts the history.

A restart (``track_tps_start`` or a wake) empties the pipeline, so a carrier taken before it never
reaches the sum of a symbol after it. The rotator's own valid stages run on through a restart, so
the decoder keeps a copy of them beside the rotator, clears it and gates the rotator's output with
it. The bound checker asserts that no product is in flight in the clock after a restart.

The architecture starts the decoder from the integer search store. After ``track_tps_start`` the
tracking unit may send the TPS carriers of the last search symbol (A+1) in list order on the seed
port, at most one per two clocks and before the first tracked symbol starts, with the bit of A+1
against A on the last one. They fill the store, and the bit enters the history. Without a seed the
first tracked symbol only fills the store, and its bit and that of A+1 are missing, so the word is
complete up to two symbols later.

The decoder uses the seed as the previous symbol of A+2 as it stands, so the tracking unit must
hand over exactly what the sequencer would have sent for A+1 in a tracked walk:

* ``iq`` of each TPS carrier from the search store, at bin ``k - (K-1)/2 + m`` (the ``bin`` field),
  rotated by the sequencer's per-symbol phase step of the integer offset for A+1, so that it
  differs from A+2's value by one step like any two tracked symbols. Without that rotation a
  large offset flips the product (a step of 2 pi m Ng / N is 0.66 turn for m = 21 at GI 1/32);
* ``flags.prbs`` of the carrier, as the decoder removes the PRBS sign itself, and
  ``flags.last`` on the last carrier of the list;
* on the last carrier, the bit of A+1 against A from the products d(k) at the TPS positions, with
  the phase step removed and the PRBS sign, which cancels in the product, left alone.

The search runs with the window frozen and fine timing has no pilot grid before A+2 drains, so no
move can fall between A+1 and A+2 and the seed is taken to share A+2's window (no rotation for a
window difference). A seed carrier that arrives while a symbol is open, or in the clock of the
symbol start, loses its place, and the bound checker asserts that none does. The seed's bit
carries no count (the count output keeps its last value). A detect takes the count of its newest
bit, and the seed is always the first bit after a restart has emptied the history, too few for a
detect, so its count is never used. The seed path was checked
against these rules and against the architecture's start from the search store, and the sweep
below measures what it gains.

Fast decode
-----------

The decoder keeps the last 68 differential bits. When the last 16 equal either sync word
(0011010111101110 in frames 0 and 2, its inverse in frames 1 and 3), the newest bit is s16 of a frame
F, and every stored bit has a known place: s_i of frame F-1 is 84 - i bits older than s16. The bit
across a frame boundary (s0) carries nothing and is never used. The decoder then assembles the word
of one frame G:

* the frame is F-1 when all of s40 to s47 of F-1 are stored, otherwise F. The cell identifier byte
  (s40 to s47) differs between odd and even frames, so it is taken whole from G and never mixed;
* s1 to s16 is the sync word of G, and s23 s24 its frame number. The low bit follows from the
  detected sync word. The high bit is s23 of F-1 if stored, otherwise s23 of F when it arrives;
* s17 to s22, s25 to s39 and s48 to s53 are the same in every frame of a superframe, so each is
  taken from F-1 if stored, otherwise from F as it arrives. A parameter change at a superframe
  boundary can therefore give a word that mixes two parameter sets (``known_issues.rst``);
* s54 to s67 are recomputed from s1 to s53 with the programmed generator.

A first bit at s2 of a frame gives no whole sync word in that frame, so while searching the
decoder also looks for the end of a frame. When the 66 newest bits were all received, with no gap
or restart among them, and the 15 oldest of them (ages 65 to 51, with the newest bit at age 0)
equal s2 to s16 of either sync word, the newest bit may be s67. The decoder then checks s1 to s67
as one codeword, with s1 taken from the matched sync word (0 in frames 0 and 2, 1 in frames 1
and 3) and s2 to s67 as received. A zero syndrome with s24 equal to the matched sync word's frame
parity locks at once, and not provisionally (False sync words). The word is that codeword, the
frame is s23 s24, and the frame offset puts the newest bit at s67 of that frame. A failed check
reports nothing, because no sync word was received, and the search goes on. A sync word detected
in the same bit takes precedence, and a restart or a wake during the check drops it. The check
runs on the syndrome divider, which is idle while searching. For example, with A at s1 the seed's
bit is s2, and the decoder locks on the bit of A+66, s67 of the same frame.

The worst start is then a first bit at s3 of a frame (A at s2). Its frame lacks s1 and s2, so the
decoder needs the next whole sync word, 82 bits from A+1 to A+82, and locks during the symbol
period after A+82 drains.

Counted from acquisition complete (``ACQ_DONE``), every start locks within the requirements' 84
symbol periods. The acquisition completes just before the useful part of A begins. With A at s1
the lock waits for the symbol periods of A to A+65, the useful part of A+66, the FFT of A+66, its
drain up to the last TPS carrier and the codeword check. The run
``b_acq_rural_cold_p20_p50_r2000`` (2K, GI 1/32, 14,784 clocks per symbol) gives the timeline
below. Its steps up to the first tracked symbol were taken with a temporary probe on the decoder's
bits outside the suite, in a run where the decoder locked on s16 of frame 2 (bit of A+83 at 84.424,
lock 71 clocks later). The last three rows follow from those figures, 17 symbol periods earlier and
with one clock less to the lock, which the run's 50 ppm sampling offset moves by less than 0.001.

============================================================ ==============================
step (A at s1 of frame 1)                                    symbol periods after ACQ_DONE
============================================================ ==============================
useful part of A begins                                      0.006
A and A+1 drained as search walks                            1.437 and 2.437
``track_tps_start``                                          2.539
seed complete, bit of A+1 (s2)                               2.658
bit of A+2 (s3), the first tracked symbol                    3.420
useful part of A+66 (s67 of frame 1) ends                    66.980
bit of A+66, frame-end codeword check starts                 67.424
lock (70 clocks after the bit)                               67.429
============================================================ ==============================

After the end of A+66 the FFT takes 3,144 clocks, the drain 3,419 and the decoder 83, in all 0.45
symbol period. For A at s_p with p from 2 to 15 the lock waits for s16 of the next frame and comes
at 85.43 - p symbol periods, at 83.43 for A at s2 (the quick run ``t2k_acq_rural_cold_p20_p50``).
That is the worst start. Its useful part of A+82 ends 82.98 symbol periods after acquisition
complete, and the FFT, drain and decoder fit in the 1.02 left. By the same sum the other starts
lock earlier, the latest of them (A at s40) at 76.43. In the four cold starts we probed,
acquisition completed 0.003 to 0.006 symbol period before a useful part began, and a later
completion would add its delay to every figure here. For A at s2 the decoder's own part is the
80.89 symbol periods from ``track_tps_start``. The 2.54 symbol periods before ``track_tps_start``
are the search on A and A+1, which the sweep below does not contain. The harness's ``STATUS``
polls read the lock 67.6 symbol periods after acquisition complete in
``b_acq_rural_cold_p20_p50_r2000`` (2K build) and 83.5 in ``t2k_acq_rural_cold_p20_p50``.

The generator is ``cfg.tps_parity_poly``: bit i is the coefficient of x^i for i = 0 to 13, the x^14
term is implied and bit 14 is ignored. The DVB-T generator x^14 + x^9 + x^8 + x^6 + x^5 + x^4 + x^2 +
x + 1 of the BCH(67,53) code, shortened from BCH(127,113), is 0x0377. The codeword is s1 to s67,
sync word included, as the standard defines it (53 information bits s1 to s53 and 14 parity bits).
The syndrome is the remainder of s1 to s67 (s1 the highest power) divided by the generator, and the
parity is the remainder of s1 to s53 followed by 14 zeros. Only s0 is left out.

False sync words
----------------

Sixteen bits equal to a sync word can also appear elsewhere in the stream, across information and
parity bits. In 8K, 64-QAM, rate 2/3, GI 1/4 with cell identifier 0x1603, for example, s52 to s67 of
frame 2 read 0011010111101110. Such false sync words are rare (73 of 20,000 random TPS settings
hold one, counted with the unit test's model outside the suite), but a search that meets one before
a true one would take s67 for s16. Two rules keep it from holding the lock. The frame-end check
(Fast decode) needs neither, because it checks a whole codeword before it locks. Like the first
rule, it can only be misled by 67 bits that happen to form a codeword with the right s24.

* When all 68 stored bits are received at the detect, s17 to s67 of F-1 are held, and the
  assembled word is that of F-1. Its held s24 and parity s54 to s67 must then equal the derived
  s24 and the recomputed parity, which is the syndrome check of F-1's codeword with F-1's own sync
  word. If they differ, the decoder pulses ``tps_reg_syndrome``, takes no lock and searches on.
* Otherwise the lock is provisional. It is taken and shown as any lock (lock event, word, frame
  offset and position), and the first complete codeword received in its framing decides it. A zero
  syndrome makes the lock stand and publishes the codeword as usual. A nonzero syndrome pulses
  ``tps_reg_syndrome``, drops the lock without ``tps_track_sync_loss`` and resumes the search with
  the bits held. The field-change comparison then starts afresh, as after reset, so the false word
  gives no change event against the next one.

That first codeword is s1 to s67 of F, complete at s67 of F, 51 symbols after the detect. Because
s17 of F-1 is missing, a provisional lock is taken at the earliest after s17 of F. A provisional lock
on a false sync word therefore lasts at most 50 symbol periods. For that time ``tps_reg_word`` may
hold a word that was never transmitted and the frame position tags are wrong. The drop does not
send the receiver back to acquisition, because the carrier tracking is unaffected. The next true
sync word is found with the frame before held whole, and its lock follows at once, at most 68
symbols after the drop. A start that meets no false sync word locks as before, so the 84-symbol
target holds for it. A start that meets one locks later, about 150 symbol periods after the start
in the worst case of the sweep below. A false sync word can still hold the lock if the 67 bits of its
framing happen to form a codeword too, which ``known_issues.rst`` lists.

The rules cost a true lock something only when a bit is received wrong. An error in the first
codeword after a provisional lock drops a true lock as well, and an error in the frame before a
detect refuses it. The lock then comes back at the first sync word whose frame before checks, one
or two frames later.

Tracking
--------

Once locked the decoder derives the position of each symbol from its count,
(count + ``tps_seq_frame_offset``) mod 272, by compare and subtract. At s16 of every frame it
compares the last 16 bits with the sync word the frame should carry. After ``tps_loss_count``
consecutive misses (a count of 0 acts as 1) it pulses ``tps_track_sync_loss``, drops the lock and
searches again with the bits it holds. At s67 of every frame whose 67 bits were all received it
computes the syndrome. A nonzero syndrome pulses ``tps_reg_syndrome`` and the word is kept, unless
the lock is still provisional (False sync words). A zero syndrome makes that codeword the new word.

Only a symbol that arrives decides. When the symbol at s16 is dropped before the decoder (an FFT
overrun, for example), no sync word was received and nothing is decided, neither a hit nor a miss,
and the next frame's s16 decides. A symbol at s16 that arrives with its sync word only partly
received, after a drop among s1 to s15, counts as a miss (after a wake it decides nothing, see Warm
wake). A dropped symbol thus costs no miss by itself, while a stream that keeps losing symbols
still loses the lock.

In the receiver a loss of lock, whether a TPS sync loss or one of the tracking loops, sends the
receiver back to acquisition, where no tracked symbol reaches the decoder and no more misses could
be counted. The tracking unit therefore pulses ``track_tps_start`` in the clock of the loss. The
lock, ``tps_seq_frame_valid`` and the position outputs drop at once and stay low until the decoder
locks again after the next acquisition, and the word and the compared fields are kept.

Each new word is compared with the previous one for the field-change event. Fields s17 to s22, s25
to s39 and s48 to s53 are compared with the previous word, and s40 to s47 with the last word of the
same frame parity. Frame number, sync word and parity are not compared. The first word after reset
gives no event. A restart by ``track_tps_start`` keeps the word and the compared fields, so a field
that changed during a reacquisition is still reported.

Warm wake
---------

The core is held in reset through sleep, so the decoder keeps nothing itself. In the first clock
after the reset the power controller pulses ``pwr_tps_resume`` with the word, the lock and the frame
offset that the decoder showed at sleep entry, and the decoder takes them back at once:
``tps_reg_word``, the lock outputs and ``tps_seq_frame_offset`` are as they were, with no lock event.
The window gives the symbols after the wake the count the keeper carried through sleep (modulo
272), so ``(count + offset) mod 272`` is still the superframe position and the sequencer tags the
first symbol after the wake. The history is empty and the first symbol after the wake has no
previous one, so bits start with the second.

While locked the decoder keeps checking the sync word at s16 of every frame. A sync word that is
only partly received after the wake decides nothing, and the first whole one keeps the lock if it
agrees and counts a miss if not, after which the usual rule of ``tps_loss_count`` consecutive
misses applies. A wrong keeper count therefore costs ``tps_loss_count`` frames before the sync loss,
and the search then finds the frame again in the bits it holds. The first codeword whose 67 bits
were all received after the wake is checked and published as usual.

The retained word also restores the field-change comparison: its common fields and its cell byte,
for its own frame parity, are compared with the next words, so a field that changed during sleep
gives an event. The cell byte of the other parity is not retained and gives no event the first
time. A word whose sync bits are zero was never decoded and restores no comparison. Without the
retained lock the decoder wakes searching, with the word kept for the registers. A
``track_tps_start`` after the wake (a failed warm check or verification) restarts it cold as
before, and the bound checker asserts that it never comes in the same clock as the wake.

Latency
-------

========================================================= ==============================
path                                                      clocks
========================================================= ==============================
TPS carrier to its product in the sum                     12
symbol end to its differential bit                        12
symbol end to lock, syndrome or change event (test-tps)   at most 84
symbol end to sync loss (test-tps)                        at most 15
========================================================= ==============================

The word is assembled and checked serially, one bit per clock, and so is a frame-end codeword, so
two differential bits must be at least 70 clocks apart. Every mode gives thousands of clocks per
symbol.

Two-branch build
----------------

The decoder of the two-branch build is built and unit-tested. Each branch keeps its own
previous-symbol store of TPS carriers (one ``msh_ram_sp`` per branch) and its own rotator, so
each branch's previous value is turned to the current window exactly as in Differential bits. The
real parts of the products are summed over the branches that count in the symbol and then over the
TPS carriers, exactly and without rounding, and a negative sum gives the bit 1. Everything after
the bit, from the history to the events, is shared and unchanged.

A branch counts in a symbol when three things hold. The tracking unit has it in service when the
symbol's drain starts (``track_all_branch``, sampled at ``seq_all_sym_start``), its valid bit
``seq_all_branch_valid`` is high in the symbol, and it captured the tracked symbol before as
well. Each branch's store is written in every tracked symbol, and a mask beside the stores keeps
which branches captured the symbol they hold. The decision of each branch travels with its
carriers through the rotator, so a change of the mask never reaches products still in flight. A
symbol in which no branch counts gives no bit, as a symbol without a previous one does, and the
history restarts there. The spec leaves that case open, and the join and leave rules make sure it
does not arise in service.

The seed after a search gives each branch's TPS carriers of A+1 to its own store, one value per
branch on ``track_tps_seed_carrier``, and one bit from the summed search products. The branches
in service when the seed's last carrier arrives are the ones whose seeded value counts in A+2.

================================ ===== ================================ ===================================
port                             dir   type                             meaning
================================ ===== ================================ ===================================
``seq_all_carrier``              in    ``msh_carrier_t [A]``            each branch's carrier
``seq_all_branch_valid``         in    ``msh_branch_mask_t``            the branch's value is captured
``track_all_branch``             in    ``msh_branch_state_t [A]``       each branch's state, in service
                                                                        counts
``track_tps_seed_carrier``       in    ``msh_carrier_t [A]``            each branch's seed carrier
================================ ===== ================================ ===================================

In the one-branch build the valid bit and the state are not read, the branch always counts, and
every bit, word, event and latency is that of release 1.0 (``make test-tps`` passes the release
cases unchanged). The sum is ``log2(ANTENNAS)`` bits wider in the two-branch build and as wide as
in release 1.0 in the one-branch build.

``make test-tps`` also builds the testbench with ``MSH_ANTENNAS=2`` (``test-tps-two``) and replays
a case list of its own from ``gen_tps_cases.py --branches 2``. Each branch gets its own channel
(gain and phase per carrier) and level, and the noise of each branch is drawn on its own. The
generator gives every symbol each branch's valid bit and service, and carriers that must not
count carry garbage (uniform over the full carrier range), noise alone, or a signal whose every
differential bit is inverted, so that counting them would change the bits. The expected bit of
every symbol comes from the same sum in floating point over the branches that count by the rule
above, and the generator checks it against the transmitted bit. The reference decoder then gives
the events, word and position after every symbol, as in the one-branch cases.

=================== ============================================================================
case                what it shows
=================== ============================================================================
two_levels_*        branch 1 at half branch 0's level on its own channel, seeded, starts s0,
                    s16, s33 and s67 in the sweep's modes: word bit-exact, lock at the
                    one-branch sweep's symbol
two_noise           branch 1 noise only at the signal's level, in service throughout
two_join            branch 1 not captured (garbage) in symbols 20 to 35, captured but not in
                    service with inverted bits in 36 to 44, in service again from 46
two_gap             branch 1 in service but not captured in six single symbols, with garbage:
                    it counts neither there nor in the symbol after
two_leave           branch 0 leaves at symbol 60 and carries garbage from then on
two_branch1_alone   branch 0 never captured, branch 1 alone
=================== ============================================================================

=========================================================== ============================================
result (``make test-tps``, seed 1, two-branch build)        value
=========================================================== ============================================
cases, symbol checks, errors                                9, 1,203, 0
lock of ``two_levels`` at s0, s16, s33, s67                 51.46, 66.45, 66.97, 52.98 symbol periods
same starts of the one-branch sweep                         51.45, 66.45, 66.97, 52.98 symbol periods
latest seeded lock of the two-branch cases                  66.97 symbol periods (limit 84)
=========================================================== ============================================

The lock comes at the same symbol as in the one-branch sweep, and the hundredths differ only by
the testbench's random clock gaps between carriers. We checked that the cases can fail with two
temporary faults in the RTL: ignoring the service state fails ``two_join``, and ignoring whether
the branch captured the symbol before fails ``two_gap``. The two-branch list has no reset, sleep, dropped symbol or
restart inside a symbol, which the one-branch list covers with the same shared logic. At the
top the decoder takes the sequencer's ``seq_all_branch_valid`` and the tracking unit's
``track_all_branch``, and the two-branch top-level results are in the Coverage plan (Two-branch
build).

Verification
------------

``make test-tps`` builds the testbench in Verilator with the bound checker (``msh_tps_chk``) and
replays the cases written by ``dv/unit/tps/gen_tps_cases.py``. The generator builds the TPS words
and their BCH parity, modulates the TPS carriers with DBPSK, and applies a random gain and phase per
carrier, a random common phase of up to 0.5 rad per symbol, window moves of up to 3 samples, an
integer offset and noise. Other carriers and search walks with TPS flags set are mixed in, and must
be ignored. The reference decoder in ``dv/unit/tps/tps_model.py`` gives the events, word, frame
offset and position expected after every symbol, and the generator checks that each word it expects
is one that was sent or a false word on a provisional lock. The testbench gives each symbol 400
clocks and times the lock from ``track_tps_start``. A warm wake is played as a reset with the
retained values in the first clock after it, as the power controller gives them, and the symbols
asleep are left out while the count runs on. The retained values are the model's word, lock and frame offset at sleep entry, which the
design's outputs were checked against.

Besides the model's expected values, the testbench holds the words each case transmitted, and a
locked word that is none of them fails the test unless its lock ends, or the word is replaced by a
transmitted one, within 50 symbol periods.

=================== =======================================================================
case                what it shows
=================== =======================================================================
sweep_00..67        every start position in the frame, 2K and 8K, seeded: word bit-exact,
                    lock within 84 symbols
sweep_unseeded_*    the sweep's streams without the seed, for the seed's gain
after_sync_*        start one symbol after the sync word, seeded and unseeded
worst_unseeded      first bit at s2 without a seed
frame_end_seeded    first bit at s2, with the seed in 2K and without it in 8K
                    (``frame_end_unseeded``): frame-end lock at the bit of s67 of the same
                    frame
frame_end_flip_*    the same starts with s24, an information bit or a parity bit of that frame
                    received wrong: the frame-end check fails with no event, and the lock
                    comes later by the other rules
frame_end_restart   a restart 40 clocks after the symbol of s67 ends, during the check: no
                    lock
frame_end_tracking  a frame-end lock, then sync checks, a constellation and a cell byte change
                    and a wrong information bit, loss count 1
provisional_then_*  a provisional lock lost before its first codeword, then a frame-end lock
                    in the search: the new lock is not provisional and survives a bad
                    codeword
cell_id_frame2      cell identifier 0x12A5: frame 1 reports 0x12, frame 2 reports 0xA5,
                    no change event
cell_id_partial     half of the cell byte stored: the word is taken from the next frame
syndrome            an information bit and a parity bit received wrong: two syndrome events,
                    word kept
field_change        constellation and high cell byte change, and a restart while locked
sync_loss           four frames with a wrong sync word, loss count 3, then a new lock
reset               reset inside a symbol with a carrier in the first clock after it, and a
                    start in the first clock after a second reset
dropped             a missing symbol count before and after the lock
dropped_assembling  a symbol dropped while the word after the sync word is assembled
restart_assembling  a restart while the word is assembled
mixed_boundary      constellation and guard changed at a superframe boundary while a fresh
                    lock takes bits from both sides: the mixed word is replaced within 50
                    symbols by the first codeword, with a change event
other_poly          another generator programmed and used by the transmitter
wake_locked         warm wake at s8 after 37 symbols asleep, loss count 1: the incomplete
                    first sync word decides nothing, the next keeps the lock, and a
                    constellation changed during sleep gives a change event
wake_slip           keeper count one symbol off: syndrome event, sync loss after two
                    misses, new lock
wake_unlocked       restart, sleep before the new lock: the wake keeps the word, searches
                    and locks without a change event
wake_cold           warm wake while locked, then a cold start three symbols later
false_sync          8K, 64-QAM, rate 2/3, GI 1/4, cell identifier 0x1603, started at s19 of
                    frame 2: provisional lock on the false sync word at s52 to s67, dropped
                    at its first codeword with a syndrome event, then the true lock
false_sync_held     the same setting locked, then a sync loss in frame 2 (loss count 1): the
                    false sync word is met with the frame before held and refused at once
false_sweep_*       eight random TPS settings drawn to hold a false sync word, three starts
                    each where the search meets it first, 2K and 8K: the false lock ends
                    within 50 symbols and a true lock follows
restart_inside      a start one clock after a full-scale TPS carrier of a tracked symbol:
                    the old product never reaches the new sum
lock_loss           the tracking unit's lock loss restarts the decoder, 9 symbols of
                    acquisition follow with search walks only, and the new start locks
=================== =======================================================================

================================================================= ==========================
result (``make test-tps``, seed 1)                                value
================================================================= ==========================
cases, symbol checks, warm wakes, errors                          190, 31,293, 4, 0
latest lock over the 68 start positions, with the seed            80.45 symbol periods
latest lock over the 68 start positions, without the seed         82.37 symbol periods
latest seeded lock over all 72 seeded starts                      80.46 symbol periods
locked words never sent (26 cases), longest held                  26, 37.99 symbol periods
latest true lock after a false one                                132.97 symbol periods
================================================================= ==========================

The locked words never sent are the 25 false sync words of ``false_sync`` and the false sweep,
dropped after at most 34 symbol periods, and the mixed word of ``mixed_boundary``, replaced after
38. Lock is timed from ``track_tps_start``, which stands for the end of the integer search, and the
testbench drains the first tracked symbol right after it. The search symbols before
``track_tps_start`` add 2.54 symbol periods in the receiver (Fast decode). The seeded worst start
is now A at s2 (first bit s3, 80.45), and A at s1 locks on the frame-end check at 64.97. Without
the seed the worst start is A at s0 (82.37), whose first bit is s2 of that frame only with the
seed, so the seed brings the latest lock 1.92 symbol periods earlier. The seed's gain depends on
where A falls in the frame. With A at s67 or s0 its two bits complete the first sync word, and
lock comes up to a frame earlier. Where they complete information bits of the first frame (A at
s15 to s39, for example) it gains up to two symbols. Where the first sync word is incomplete
either way and every bit the word needs arrives later (A at s3 to s14, for example), it gains
nothing, and the testbench's short symbols show the seed's own transfer time instead. The
testbench sends one seed carrier every two clocks, so that time is 34 clocks in 2K and 136 in 8K.
The testbench fails if the seed brings the latest lock less than one symbol earlier.
