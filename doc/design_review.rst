Design review
=============

Cases 1 to 14 were found by working concrete cases through the architecture
before design work, and cases 15 to 18 by a second pass over it. Each of these
failed on the architecture as first written. Cases 19 to 49 were found later,
in the RTL, its checkers and tests, and the upset campaign, and case 50 in a
review of the change that folded the CORDIC gain into the energy multiply.
Cases 51 and 52 were weaknesses in the known-issues list that a later change
of the specification and RTL removed, and case 53 was found by working cases
through that change. Cases 54 and 55 were found by working cases through the
merged tree after slow control before the lock, the voted reset trees and the
size checks had landed. A case that failed on the RTL names the module,
register or signal that it failed on. Cases 37, 38 and 41 were faults
of the campaign and of two checkers, and they name the test or checker
instead. Case 43 was a behaviour of the reset synchronizers that the
specification stated until case 52 removed it, and cases 45 and 49 were gaps
in the specification that needed no RTL change. Cases 15 and 16
also give the reason why the output path samples the packing logic three times
instead of holding it, and case 17 the reason why every strobe is examined. The
table gives the fix that is now in the specification and the test or run that
covers it. A test name is run by the make target ``run-<name>``, and other runs
are named by their make target.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A shower crossing followed by an empty one: the cluster unit read the
       calibrated energies after they already held the next crossing, so the
       cluster summed to zero. Link-error bits, BC and status had no path past
       calibration.
     - serious
     - Every unit forwards the crossing record in its own pipeline registers,
       and the cluster unit forms the per-cluster link-error flag.
     - top_shower_empty, top_link_errors
   * - 2
     - The quality and saturation flags of a slot reached the output unit from
       a later crossing, so a good cluster was cut.
     - serious
     - Quality and late flags travel with their cluster through both network
       units and the exponential stage.
     - top_random, top_quality_alternate, mac
   * - 3
     - An exponential input of 2.0 was clamped at the hyperbolic convergence
       limit, so most of the 16-bit input range failed by construction.
     - serious
     - The log correction is signed Q15 (-1 to 1), wholly inside convergence.
       The head's saturation is the exp clamp.
     - exp, top_exp_clamp, top_exp_clamp_round, top_random
   * - 4
     - A 2^-14 exponential error moves a corrected energy of 48,000 by 3.8 LSB,
       and merging four full-width iterations needs about 3.8 ns.
     - serious
     - Internal budget of about 2^-17. The merged stage takes its directions
       from parallel compares and its values from constant tables.
     - exp, top_accuracy, make synth (timing of aa_exp)
   * - 5
     - One saturated cell with any correction exceeded 16 bits, so every large
       cluster saturated and the energy order became a tie-break.
     - serious
     - The corrected energy is in units of 2^k raw LSB with k in the OUT
       section.
     - top_max_exponent
   * - 6
     - Synthesis merges identical copies and voters, so timing and area would
       describe a design without redundancy.
     - serious
     - Each copy is a kept leaf cell with its own reset tree, and ``make
       synth`` counts the flops of every copy in the netlist.
     - make synth (copy count of every protected register)
   * - 7
     - A glitch on the input of a single output register was latched and held
       for the whole crossing.
     - serious
     - Three staging copies and three output registers, voted at the port
       (see cases 15 and 16 for the final timing).
     - top_campaign, make campaign (200,000 crossings)
   * - 8
     - Layer-one constants are read over fifteen cycles, so a swap between two
       reads mixed two banks in one crossing.
     - serious
     - A ten-entry triplicated bank history. Every section bus carries the bank
       of the crossing its reader serves.
     - top_swaps, top_relock_bank, wts, make formal (aa_wts_swap)
   * - 9
     - A neighbor-table write landed between seeding and clustering, so one
       crossing used two tables.
     - serious
     - Every constant read after the receiver is banked and changes only by
       swap. Registers read by the receiver apply from the next crossing.
     - wts (both neighbor-table readers), top_bank_i2c, top_swaps,
       top_bank_map_i2c (a neighbor-table row written over I2C in traffic)
   * - 10
     - A two-byte bias written to the inactive bank was split by a swap between
       its bytes. In the RTL the refusal alone did not hold: a lower byte
       refused while armed, or in the last cycle of the blocked window, left
       the holding lanes as another constant had filled them, and the later
       byte of the same constant, taken after the window, committed them
       (B1[4] = 0x3C4E from lane 0 of a GAIN write, GAIN[33] = 0x5A5).
     - serious
     - Swaps are armed over I2C, bank writes are refused while armed and for
       ten crossings after a swap, and multi-byte constants commit on their
       last byte. A byte above the first of a constant is taken only when the
       bank write judged just before it was the byte below it, taken, so a
       constant holds its old value or a value written whole (aa_wts,
       ``u_chain_reg``).
     - top_torn_swap, top_torn_window, top_torn_prelock, top_torn_spike,
       top_swaps, the top_swap_window tests, top_campaign, top_bank_i2c, wts
   * - 11
     - A single upset in the reset synchronizer reset all copies of every
       triplicated register without any correction being counted.
     - serious
     - Three reset synchronizers and trees. Tree k resets copy k.
     - top_campaign, top_upset_flops, make campaign
   * - 12
     - A word with a parity error at BC0 marked a healthy link misaligned until
       the next resync.
     - serious
     - The BC0 check uses good-parity words only, and a matching BC0 clears the
       state.
     - top_bc0_header
   * - 13
     - Empty slots took a reciprocal and a log of zero and raised saturation
       flags and counts.
     - minor
     - Slot valid bits from seeding. Empty slots have zero features, raise no
       flag, count nothing and are sent as zero words.
     - top_empty, top_showers, top_counters, feat
   * - 14
     - A programmed footprint of 43 saturated cells wrapped a 23-bit cluster sum
       and broke the energy invariant.
     - minor
     - Cluster, ring and crossing sums are 24 bits.
     - clus (dense table, every cell saturated)
   * - 15
     - In cycle 140 the port vote still held the previous crossing's word in
       one copy, so one glitch at cycle 138 corrupted the word taken with
       m_valid.
     - serious
     - Staging copies load at the ends of cycles 136, 137 and 138, and all
       three output registers load together at the end of cycle 139.
     - top_campaign
   * - 16
     - A glitch at the load of the single hold register was sampled three
       times, so all three copies carried it.
     - serious
     - The hold register is removed. Each staging copy samples the packing
       logic at its own edge from result registers that are stable for the
       three edges.
     - top_glitch_pack, top_campaign
   * - 17
     - Fast commands were sampled only at the old phase 0, so after the strobe
       moved a resync could never arrive and only a hardware reset recovered
       the block.
     - serious
     - Every strobe is examined. A valid resync at another phase relocks the
       phase and its crossing is taken.
     - top_strobe, ctl
   * - 18
     - One corrupted BC0 command left the bunch counter running past the orbit,
       so every link mismatched and all energy was zeroed for a whole orbit.
     - serious
     - The bunch counter wraps by itself after ``ORBIT_LAST``, so BC0 only
       reloads it and runs the alignment check.
     - top_lost_bc0, ctl
   * - 19
     - A glitch on the packing logic at the end of cycle 132 was stored in a
       shared packing register that all three staging copies sampled, so the
       word sent with m_valid was wrong (the hold register of case 16 under
       another name). Failed on the RTL before the fix in top_glitch_pack.
     - serious
     - The packing register is removed. Each staging copy samples the packing
       logic at its own edge (136, 137, 138) from result registers that hold
       the crossing from cycle 133 to 143, and samples the fill state itself.
     - top_glitch_pack
   * - 20
     - A glitch on the one output-register enable at the end of cycle 138
       loaded all three output registers early, so the port changed in cycle
       139 without m_valid. The staging copies also decoded one phase bus.
       Failed on the RTL before the fix in top_glitch_enable.
     - serious
     - Staging copy, output register and m_valid copy *k* decode their
       enables from phase register copy *k* (see case 32 for the final
       decode).
     - top_glitch_enable
   * - 21
     - One flip of the packer's fill flop zeroed a whole crossing, one glitch
       on the shared m_valid decode added or dropped m_valid, and the counter
       event flops were single. Failed on the RTL before the fix in
       top_glitch_valid and a directed flip.
     - serious
     - The fill and event flops are replaced by decodes of the voted fill
       state, the voted header and the result registers. m_valid is three
       copies, each from its own phase copy, voted and counted (see case 36
       for the final form).
     - top_glitch_valid
   * - 22
     - A glitch captured in one output register stayed wrong for the whole
       hold, so one glitch on another copy in the next crossing changed the
       port without m_valid.
     - serious
     - Between loads each output register is rewritten from its own voter, so
       a spoiled copy is repaired at the next edge.
     - top_glitch_enable, top_campaign
   * - 23
     - One flip of the beat register of layer one selected the wrong weight
       row for a beat and corrupted a cluster energy. The beat, cluster,
       accumulate, requantization and token flops of both network units were
       single. Failed on the RTL before the fix in top_upset_flops.
     - serious
     - Both network units share one MAC-array module whose load enables are
       decodes of the voted phase. Its operand selects (the beat, the
       layer-one cluster and the first requantization group) are decoded one
       cycle ahead into one triplicated register, which keeps the phase decode
       out of the multiply stage, so a flip of one copy is outvoted.
     - mac, top_upset_flops, top_random
   * - 24
     - An upset in the single strobe flop while the command pins held a valid
       resync relocked the phase onto a wrong grid and flushed ten crossings.
       An upset in the command flop after its parity check executed any
       command, for example an armed swap in the wrong crossing.
     - serious
     - Lock, relock, crossing start and commands are decided from the pins in
       the strobe cycle and held in one triplicated decision register.
     - ctl, top_strobe, top_campaign
   * - 25
     - The phase bus was the relock correction after the strobe and command
       flops and a compare of the voted phase, and it fed the load enables of
       every unit in the same cycle.
     - serious
     - The phase is the vote of three registers with no logic behind it. The
       correction is made one cycle earlier on the pins.
     - ctl, top_strobe, top_resets, make synth
   * - 26
     - The crossing fields (BC, BC0, link mask) and the per-link error flags
       of the link receiver were single flops, so an upset at a BC0 crossing
       could mark good links misaligned and zero their cells until the next
       matching BC0. Flips of the mask and error flops corrupted output in
       top_upset_flops on the RTL before the fix.
     - serious
     - The taken crossing fields, the error flags and the link-error pulse
       are triplicated.
     - top_upset_flops, top_campaign
   * - 27
     - The I2C pin synchronizers were single flops, so an upset there was
       never outvoted or counted.
     - minor
     - Three first-stage copies are voted, and the second stage is
       triplicated and counted. The first stage is not compared, because its
       copies may resolve a pin edge one cycle apart.
     - ctl
   * - 28
     - The copy comparison of a 6,144-bit bank ORed every bit in one cycle, a
       path across the whole bank (``mismatch_reg`` of aa_tmr_reg, loaded from
       a compare of the three whole copies).
     - minor
     - The comparison is two registered OR levels, so a disagreement is
       flagged exactly two cycles later for every width.
     - wts, make formal
   * - 29
     - A relock crossing has no phase 0, so the blocked window after a swap,
       counted in phase-0 cycles, stayed blocked one crossing longer than the
       specification allows (``block_reg`` of aa_wts_swap counted down only at
       phase 0).
     - minor
     - The window counts crossing starts and ends at the start of the tenth
       crossing.
     - wts
   * - 30
     - The upset campaign flipped only copies of the protection cell, so it
       could hit only state that was already protected. Single control flops
       (layer beats, tokens, receiver mask and error flops, the packer's
       event flop) were never flipped. On the RTL before the fixes, 52 of 567
       directed flips corrupted output or tripped a check.
     - serious
     - A scan of every flop of the design, less the data registers named by
       class with a reason, gives the upset targets, and the campaign and a
       directed test flip all of them.
     - top_upset_flops, top_campaign
   * - 31
     - Synthesis merged the three identical reset synchronizers into one and
       buffered it to all three reset trees, so one upset in it would reset
       every copy of every protected register (case 11 again, in the netlist).
       Found by the first complete run of make synth.
     - serious
     - Each synchronizer is a kept cell of its own, and make synth fails
       unless it finds the synchronizers separate and every protected copy
       at its full width in flops.
     - make synth (reset synchronizer check, copy count)
   * - 32
     - An upset in phase copy *k*, or a pulse on reset tree *k*, in an output
       copy's load cycle, together with a glitch on another output copy in the
       same crossing, spoiled two of the three output copies, so the port
       showed the previous crossing.
     - serious
     - Each output copy votes the three phase copies with its own voter and
       decodes its staging, output and valid enables from that vote.
     - top_campaign_vote, top_campaign, top_upset_flops
   * - 33
     - The test-pattern flag of a crossing was held in one unprotected flop of
       aa_rx, so one upset marked a crossing as test pattern.
     - moderate
     - The flag is a bit of the triplicated crossing fields of aa_rx.
     - top_upset_flops
   * - 34
     - A reset-tree pulse that made a phase copy and an ``m_valid`` copy
       disagree in one cycle was counted twice, because the two comparisons had
       different delays.
     - minor
     - The ``m_valid`` copies are compared through two registered levels like
       every other control source (see case 36, which removes these copies).
     - ctl, top_upset_flops
   * - 35
     - An upset in a reset synchronizer stage at phase 12 reset copy *k* of
       every protected register two cycles later, in the next crossing, where
       an allowed upset of another copy of the same bit left two copies wrong.
       Found by make campaign (seed 1, 493 crossings).
     - serious
     - Each synchronizer samples ``rst`` in two kept chains and asserts its
       tree only while both are set, so one stage upset resets nothing. The
       reset latency is unchanged. Case 52 keeps these synchronizers and
       drives every tree from the vote of all three, which outvotes one stage
       upset as well.
     - top_upset_flops (every synchronizer stage flipped, no event owed)
   * - 36
     - A glitch on one ``m_valid`` decode followed by an upset of another
       ``m_valid`` copy in the next cycle raises ``m_valid`` outside the output
       slot, or drops it in the slot. ``m_data`` is not affected. Found by make
       campaign (5 pulses in 151,000 crossings), and top_campaign_valid failed
       59 assertions in 2,000 crossings on the registered copies.
     - serious
     - ``m_valid`` is held in no register. Each output copy decodes its own
       term from its own votes of the phase, lock and late-slot copies, and the
       port is the majority of the three terms.
     - top_glitch_valid_upset, top_campaign_valid, make campaign
   * - 37
     - The campaign drew glitches off the crossing grid, so two glitches could
       land in one crossing, which the fault model excludes, and it never drew
       the ``m_valid`` decode.
     - minor (test)
     - One upset and one glitch per crossing on the grid, with every glitch
       point drawn.
     - top_campaign
   * - 38
     - The bank history check fired in the cycle after a relock that moves the
       phase. Every reader then serves a crossing started before the relock,
       which is flushed, so the design was right and the check was not.
     - minor (checker)
     - The specification states which readers are checked around a relock, and
       the property and proof check only readers of crossings started since the
       last phase jump.
     - make formal (aa_wts_swap), top_relock_bank
   * - 39
     - One voted reset cleared the staging copies and output registers of
       aa_out together. A glitch on it in the output load cycle gave four zero
       words with ``m_valid`` high.
     - serious
     - Each output copy resets from its own vote of the three reset trees.
     - top_campaign_valid and make campaign (glitch point on each copy's reset)
   * - 40
     - Synthesis found the three repair voters of the output copies equal to the
       port voter and kept one cell per bit, so one glitch on that cell between
       loads would be written into all three copies.
     - serious
     - Every vote of aa_out is a kept ``aa_vote`` cell, and the synthesis
       summary fails when a kept voter is merged or shared.
     - make synth (voter check), make pnr (synthesis of aa_out alone)
   * - 41
     - The register checker failed in every cycle after an upset of a
       comparison stage dropped an event that the specification lets it drop,
       and failed once on copy upsets in consecutive cycles across a crossing
       boundary. It stopped long campaigns at the assertion limit.
     - minor (checker)
     - The checker compares every copy load and every correction event with
       exact one-cycle rules and excuses a comparison-path upset only when it
       has seen that stage change.
     - tmr_prop, make tmr_prop-faults, make campaign
   * - 42
     - The register file showed the receiver's ``MISALIGN`` offset unmasked.
       It read zero for an aligned link only because aa_rx cleared it.
     - minor
     - aa_ctl_regs reads the offset of an aligned link as zero, with an
       assertion.
     - ctl
   * - 43
     - With an asynchronous release of ``rst`` the reset trees could leave
       reset one cycle apart. A strobe in that cycle was taken by one copy
       only, so the lock waited for the next strobe and one correction was
       counted. Each of the three aa_reset_sync cells sampled ``rst`` on its
       own, so their ``rst_out`` could fall one cycle apart.
     - minor
     - First the reset section stated the effect and asked for a synchronous
       release or no strobe in that cycle. Case 52 removes the effect and the
       caveat.
     - see case 52
   * - 44
     - The comparison stages that carry corrections to the upset counters have
       no reset, so a reset of one edge just after power-up counts a
       correction (``group_reg`` of aa_or_tree, in the copy comparisons of
       aa_tmr_reg and aa_ctl_phase and in the group trees of aa_ctl and
       aa_wts).
     - minor
     - First the reset section asked for ``rst`` to be sampled high at least
       seven times after power-up. Case 46 replaces this with a reset of the
       comparison stages.
     - see case 46
   * - 45
     - Staged weight rows, requantization shifts, the header bank bit and the
       test-pattern link words hold copies of configuration once, so by the
       letter of the data rule they were control without three copies.
     - minor (specification)
     - The specification counts a copy of a constant taken for one beat or one
       crossing as data, because a flip there reaches only that crossing.
     - none
   * - 46
     - A reset of two edges from random power-up state, or a short reset in
       traffic: the copy comparisons and OR-tree stages kept their values
       through reset, so a power-up value or a correction in flight was counted
       after it and a ``CNT_UPSET_*`` counter could read 1 (the ``group_reg``
       stages of aa_or_tree named in case 44).
     - minor
     - Every comparison and OR-tree stage is reset by reset tree 0 directly,
       never by a vote of the trees. The rule of seven samples after power-up
       is dropped, and the shortest legal reset is two samples of ``rst`` at
       any time.
     - top_reset_counters, make formal (aa_tmr_reg), tmr_prop, ctl
   * - 47
     - ``rst`` sampled high just before an output slot: in the first cycle of
       reset ``m_valid`` and the words from before the reset were still at the
       port, and SDA stayed driven in an acknowledge slot, because the
       registers clear one cycle after the trees rise. The specification said
       the port is quiet during reset. In aa_out, ``valid_term`` and the
       inputs of ``u_data_vote`` had no reset term, and in aa_ctl_i2c
       ``i2c_sda_oe`` was ``sda_oe_reg`` alone.
     - minor
     - Each output copy holds its ``m_valid`` term low while its own vote of
       the reset trees is set, a vote of the three copy reset votes zeroes
       ``m_data`` after the data vote (see case 48), and the I2C target
       releases SDA on the vote of the trees. The reset section gives every
       edge from the first sample of ``rst`` to the first strobe and START
       that are taken.
     - top_reset_ports, ctl
   * - 48
     - A glitch on the reset vote of one output copy in phase 13 or 0, with
       the fix of case 47 gating each copy's word ahead of the data vote: in
       those phases the copies hold different crossings, so the zeroed copy
       and the copy still holding the old crossing outvoted the new one and
       ``m_data`` changed inside the cycle (``top_campaign``, crossing 468).
       The gate was ``port_words`` of aa_out, each copy's ``word_reg`` masked
       by its ``copy_reset``.
     - serious
     - The copies' words enter the data vote ungated, and ``m_data`` is zeroed
       after the vote by a kept vote of the three copy reset votes, so a glitch
       on one of them is outvoted.
     - top_campaign, top_campaign_valid, top_reset_ports
   * - 49
     - A STOP and the next START with SDA sampled high at fewer than 32
       edges between them: the spike filter of ``aa_ctl_filter`` removes that
       pulse, so the target sees neither condition and continues the earlier
       transfer. After a write it writes the next device address at the
       pointer and does not acknowledge the address. The specification gave
       no bus-free time.
     - minor (specification)
     - The I2C target section gives a bus-free time of 33 cycles and the
       outcome of a START that comes sooner. The RTL is unchanged.
     - ctl, top_bank_i2c, top_counters, top_relock_bank
   * - 50
     - The results of the exponential stage were taken before its gain
       moved into the energy multiply. The README gives a largest error of
       8.73e-6 at z = -27407, but the new arithmetic gives 7.88e-6 at
       z = -27373. The layout pass at +138.3 ps, the 13,972 cells of ``make
       synth`` and the gate-level runs of 14,770 cells were made with the
       old four-term multiply of about 12 by 11 bits. The new
       ``aa_exp_scale`` adds rows of 46 and 40 bits in cycle 112 and the
       56-bit ``product_reg`` sum in cycle 113, wider than the 32-bit add of
       the cycle budget, and no run has timed them.
     - minor
     - None in the RTL. The README takes the error that ``make run-exp``
       gives on the changed stage, and the synthesis, layout and gate-level
       figures of aa_exp must be taken again.
     - exp (error figure); no test yet for the timing (``make synth``,
       ``make pnr`` and the gate-level runs of aa_exp on this RTL)
   * - 51
     - A board whose strobe or links are missing: the I2C target ignored the
       bus until the first strobe locked the phase (the ``enable`` input of
       aa_ctl_i2c was the lock), so ID, ``STATUS`` and the link counters could
       not be read to find out why, and the banks and link settings could not
       be loaded before fast control started, which is the usual bring-up
       order.
     - moderate
     - The target runs from the end of reset whether the phase is locked or
       not. The specification gives what every access does before the lock,
       that the lock and every relock leave a transfer in progress untouched,
       and the edge at which the first START after reset is taken.
     - ctl, top_bringup_*
   * - 52
     - ``rst`` released close to a clock edge: each tree was the AND of its
       own two chains, and the six chains could sample the release one edge
       apart, so the trees left reset a cycle apart. A strobe in that cycle
       was taken by the copies of the released trees only and lost, a
       correction was counted in ``CNT_UPSET_CTL`` with no upset, and a
       disagreement in flight could be dropped. The specification asked for a
       synchronous release, which a reset pin driven from off the chip does
       not give.
     - moderate
     - The three synchronizers of case 35 stay, each the AND of its own two
       chains, and every tree is the majority of all three synchronizer
       outputs through a kept voter of its own (``g_reset[k].u_reset_vote``
       in aa_top), so all trees leave reset on the same edge for any release
       time, and a single upset in a chain stage neither asserts nor releases
       a tree. The caveat leaves the specification.
     - top_reset_release*, make synth (six chains and three tree voters, each
       a kept cell)
   * - 53
     - Two upsets allowed by one upset per crossing, the first in the last
       cycle of crossing *n* in ``stage_reg[0]`` of ``g_chain[0].u_chain`` and
       the second in the first cycle of crossing *n* + 1 in ``stage_reg[1]``
       of ``g_chain[1].u_chain`` (aa_reset_sync): both chain outputs are set
       in the same cycle and outvote the third chain, so all three trees
       assert for one cycle and every copy of every register takes its reset
       value. The configuration, the banks and the lock are lost. With the
       AND of two chains per tree of case 35 the same two upsets reset one
       copy, which the other two outvoted.
     - serious
     - This was the first form of the change of case 52, which voted three
       single chains. Each voter input is now a synchronizer that ANDs two
       chains, as case 35 built them, so two chain upsets set at most one
       voter input and can never assert a tree, and one upset can never
       release one. During reset two upsets in chains of different
       synchronizers in one cycle still release every tree for that cycle,
       and the reset goes on, as the reset section states.
     - top_reset_release_pair (two chains of one synchronizer and of
       different synchronizers set in one cycle outside reset, two chains of
       different synchronizers clear in one cycle during reset)
   * - 54
     - The top-level testbench on the merged tree: the reset tests, the
       bench's model of reset (``tb_reset`` in aa_tb) and the chain list of
       top_reset_release_upset were written for the three single chains of
       the first form of case 52 (``dut.u_reset_sync.g_chain[k]`` and
       ``dut.u_reset_sync.rst_tree``), which case 53 replaced by
       ``g_reset[k].u_reset_sync.g_chain[j]`` in aa_top, six chains in three
       synchronizers. The paths do not resolve (slang on aa_tb reports
       ``could not resolve hierarchical path name 'u_reset_sync'`` at eight
       places in the reset tests, and ``make top-build`` stops with 28
       Verilator errors of the form ``Can't find definition of
       'u_reset_sync'``, all in the reset tests), so the top-level bench
       does not build and no top-level test runs. Past that, ``tb_reset`` votes three single
       chains instead of three ANDs of two, so it moves on a late chain where
       the RTL does not (a chain that takes the release late leaves its
       synchronizer on time), and the scan check expects three chain
       registers where aa_top has six.
     - serious
     - The reset tests force and watch the chains of
       ``g_reset[k].u_reset_sync`` and ``rst_tree`` of aa_top, the bench's
       view of reset ANDs the two chains of each synchronizer before the
       vote, and the scan check expects six chains of two stages.
     - top_reset_release_late, top_reset_release_upset,
       top_reset_release_pair (the top-level build)
   * - 55
     - ``rst`` falls close to an edge, and synchronizer 0 takes the release
       at edge *e* while synchronizers 1 and 2 take it at *e* + 1, which is
       B0. In the cycle after B0 synchronizer 0 is already low, so the trees
       hang on the other two alone. One upset that clears ``stage_reg[1]`` of
       ``g_reset[1].u_reset_sync.g_chain[0].u_chain`` in that cycle releases
       every tree a cycle before B1, and a strobe sampled at B1 locks the
       phase. The Reset section ignores inputs sampled at B1 and says that a
       single chain upset never releases a tree during reset. The same holds
       at the start of reset: with synchronizer 2 taking the rise an edge
       late, one upset in the cycle after A1 leaves the trees asserted in the
       cycle after A2 only, so the shortest legal reset becomes the one-cycle
       reset that the specification does not call legal. All trees move
       together, so no copy disagrees and nothing is counted. Shown by a
       scratch Icarus run of aa_top with the late synchronizers forced and
       the upset deposited (phase 1 and locked after B1 with the upset, strobe
       ignored without it).
     - minor
     - The Reset section states the exception: in the cycle in which the
       synchronizers disagree on a change of ``rst``, one chain upset can move
       every tree by one edge, and a reset that must survive it holds ``rst``
       high for at least three edges. The RTL is unchanged, because the event
       needs an upset in the one cycle of a metastable release, all copies
       still move together and nothing is corrupted or counted.
     - none (scratch Icarus run only)

Later features
--------------

The CRC readback of the banks and the cluster-position head were each
reviewed before their RTL was written, in the same way as the architecture.
The cases were worked through the plan of the feature with the requirements,
the architecture and the release 1.0 specification as the only input. Cases
56 to 59 failed on the plan of the CRC readback as first written, and cases 60
to 63 on that of the position head. Each fix is now part of the specification
(Aachen-MLP interface specification, CRC readback for cases 56 to 59, and
Network, Cluster word, Bank space and Internal schedule for cases 60 to 63).
The tests named for cases 60 to 63 are those of the position head, and their
results are recorded with the other runs, not here.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 56
     - A host reads ``CRC_A``, then ``CRC_B``, then a FRESH byte shared by
       both, in one burst. The low byte of ``CRC_A`` is fetched a few cycles
       before a clean pass over bank A publishes, so it belongs to the old
       result. The read of ``CRC_B`` reloads the shared snapshot, and the
       FRESH byte then shows ``FRESH_A`` already set. Software takes the
       stale CRC as the confirmation of a bank that was loaded wrongly.
     - serious
     - Each CRC register is five bytes long and holds its own FRESH bit in
       byte 4. A read of byte 0 loads a snapshot of bytes 1 to 4 of that
       register alone, which the other register never changes. The
       specification gives the publishing edge of every pass and a bound in
       cycles from the last byte taken into a bank to its published CRC.
     - top_crc_snapshot, top_crc_load_random, top_crc_load_pm127, ctl
       (publication one cycle before, in and after the byte-0 fetch, reads
       of both registers interleaved)
   * - 57
     - A gain at offsets 0 and 1 of bank B is rewritten. Its high byte
       commits both bytes one edge before the pass over B counts as
       started, while the walker has already taken offset 0. The pass folds
       the old low byte and the new high byte, sees no taken byte inside its
       window and publishes, with ``FRESH_B`` set, the CRC of an image that
       the bank never held.
     - minor
     - A byte taken into a bank spoils the pass over that bank when it
       commits at any edge from the one before the pass's first read
       through the publishing edge. At the publishing edge the clear of the
       FRESH bit wins over the set.
     - top_crc_spoil, wts (commits at *F* - 2, *F* - 1, *F* + 1 and *L* + 1
       to *L* + 4 of a pass), model
   * - 58
     - Host software written for the CRC readback runs on a release 1.0
       block. It reads zero for ``CRC_B`` and its FRESH bit from addresses
       that release 1.0 leaves unused, takes this for a pass that has not
       ended yet, and polls forever, because an absent feature and a result
       not yet published look alike.
     - minor
     - ``REVISION`` reads 0x02 on a block with the CRC readback, and every
       later feature raises it by one. New registers and bank constants take
       only addresses that release 1.0 leaves unused, so every register of
       release 1.0 keeps its address and reset value.
     - top_crc_reset, top_crc_midpass_reset, top_bringup_no_strobe,
       top_reset_counters, ctl
   * - 59
     - ``QTHR`` is written as 0xFFFB and reads back as 0xFB 0x03, because
       the bits above its width are not stored. The CRC that software forms
       over the bytes it wrote never matches the CRC of a correctly loaded
       bank.
     - minor
     - The expected value is the CRC-32 of the readback image, in which
       unused offsets are zero and every constant is masked to its width.
       The specification gives the mask of every byte, and the register
       header gives the image length and ``aa_mlp_bank_mask``.
     - top_crc_masks, crc (zlib on the ``wide_bits`` set against
       ``random_s1`` and the model)
   * - 60
     - A cluster with ubar = 0 on the u = 0 edge of the grid, whose head gives
       du = -1: ubar + du = -1, so U is clipped to 0. The plan raised
       ``LAYER_SAT`` for every clip of U or V, so about half the clusters
       along two edges of the module would carry the flag in normal running,
       and the flag would no longer point to an arithmetic fault.
     - serious
     - Only a clip of *du* or *dv* in its requantization sets the cluster's
       POS flag, which shows as ``LAYER_SAT`` in the cluster word and the
       header and counts in ``CNT_POS_SAT``. A clip of U or V at 0 or 63 is a
       limit of the field and raises nothing.
     - top_pos_edges (clusters seeded on every edge of the grid, position
       weights that push outward and inward, *du* and *dv* at both
       requantization limits, U and V clipped at 0 and 63, flags and
       ``CNT_POS_SAT`` against the model), model
   * - 61
     - A second head beat that splits the 16 inputs delays every head result
       by one cycle, and the exponential stage with it. Worked through the
       plan, the ``ESHIFT`` read of cluster 2 then fell one cycle after its
       bank window, and a swap between crossings *n* and *n* + 1 rounded the
       third cluster of crossing *n* with the shift of the new bank. On the
       windows of the specification the delayed read lands in cycle 124, the
       last cycle of the window, so the energy path would keep no margin.
     - serious
     - The beats are split by output pair. Beat 0 forms *z* and *q* from all
       16 inputs in the cycles of release 1.0, and beat 1 forms *du* and *dv*
       one cycle later, so the energy path keeps its schedule and windows.
       Both beats of all three clusters lie inside the windows of the HW
       section and of the head multipliers and shifts.
     - top_pos_swap (a swap between adjacent crossings that changes the
       position rows and ``ESHIFT`` together, all three clusters valid,
       compared with the model), mac (the two-beat head cases)
   * - 62
     - aa_out was to add *du* to the 6-bit centroid, but the rule needs ubar
       with six fraction bits. ubar = 7 with *du* = 1 gives U = 1 by the rule
       and 0 from the coarse centroid.
     - minor
     - ubar and vbar travel in the sideband as 9-bit values with six fraction
       bits in place of the 6-bit centroid, and aa_out forms U and V from
       them.
     - top_pos_carry (ubar and *du* chosen so that the low three bits carry
       into U, and vbar and *dv* into V, compared with the model), model
   * - 63
     - A release 1.0 bank image loaded into a bank that once held position
       weights leaves the position rows as they were, so U and V are
       corrected by weights of another network. The CRC of the bank no longer
       matches that of the image either, because it covers the new bytes.
     - minor
     - A bank image of ``REVISION`` 0x03 runs to offset 0x09E9. An older
       image is padded with zeros to that offset and written whole, and zero
       position rows give the words of release 1.0.
     - top_pos_padded (a swap from a bank with position weights to a padded
       release 1.0 image, the words of release 1.0 and the CRC of the padded
       image against the model), top_pos_zero

Bank write order
----------------

The rule that refuses a byte above the first of a bank constant unless the
bank write judged before it was the byte below it, taken, is the RTL answer to
case 10. It was reviewed after its specification and RTL were written, with
the Aachen-MLP interface specification (Register map, Bank space, I2C target,
Access before the lock, Redundancy and upsets, Concurrent requests) and aa_wts,
aa_wts_store and aa_wts_array as input. A scratch bench outside the tree wrote
every offset of bank B alone after an unused offset, wrote every constant
whole and read it back, and wrote every byte above the first after its lower
bytes with an active-bank write, a read or an unused offset between. It ran at
the block size and at the layout size of aa_wts, with single-copy upsets of the
new register, of the match bit of the request register and of the holding
lanes in the middle of a constant, and the RTL did what the specification
states in every case. Cases 64 to 66 are gaps of the specification text.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 64
     - After reset and before any strobe, byte 1 of GAIN[0] of bank B
       (0xA001) is written alone. Access before the lock states that a byte
       addressed to the inactive bank is taken unless a swap is armed, while
       Bank space states that it is refused because its lower byte has not
       been written since reset. The RTL refuses it. The Concurrent requests
       row for a swap, an arm or a blocked window between two bytes reads as
       if each of them ends the constant, but a low byte taken into bank B,
       ``CTRL.ARM`` written 1 and then 0, and the high byte written next
       commit both bytes, because no bank write came between and no byte was
       refused.
     - minor
     - Access before the lock states that a byte to the inactive bank is
       taken unless a swap is armed or the byte breaks the order of a
       constant. The Concurrent requests row states that the constant ends
       only when one of its bytes is refused, and that an arm, a disarm or a
       swap with no bank write between lets the next byte continue it.
     - top_torn_prelock (a byte above the first alone before the lock, then
       the constant whole, and an arm and disarm between two bytes, compared
       with the model), model self-test
   * - 65
     - GAIN[*i*] of bank B is written as two one-byte transfers, each with its
       own pointer, and SDA is high for fewer than 32 cycles between the STOP
       of the first and the START of the second. As the I2C target section
       states, the STOP's bit and the device address form the byte 0x2C,
       written at offset 2\ *i* + 1. It follows its taken low byte, so it is
       taken, and GAIN[*i*] commits with 0xC in its high bits. The device
       address is not acknowledged, the host repeats the second transfer, and
       its byte at 2\ *i* + 1 is refused, because the bank write before it was
       2\ *i* + 1 itself. GAIN[*i*] keeps the high bits of the spike, while the
       Register map states that a constant always holds its old value or a
       value written whole, and Bank space that a constant whose later byte
       is refused keeps its old value. With the lanes of release 1.0 the
       repeated transfer repaired the constant.
     - minor
     - No RTL change, because the target cannot tell the merged byte from
       data. The spike paragraph of the I2C target section states that the
       merged byte can complete a constant whose lower bytes the transfer
       before it wrote, and that after a write transfer whose next device
       address is not acknowledged you must rewrite every constant that it
       touched from its first byte. The Register map sentence counts the
       merged byte as written.
     - top_torn_spike (a STOP followed by a START after 31 cycles of SDA
       high, the merged byte completing B1[2], the refused repeat and the
       whole rewrite, compared with the model)
   * - 66
     - One copy of the register that follows the constant in progress
       (``u_chain_reg`` of aa_wts) is flipped. The RTL counts the
       disagreement in ``CNT_UPSET_WTS``, but the WTS row of the group table
       under Redundancy and upsets does not list that register, and the REG
       row lists a holding register too, so a test written from the
       specification cannot tell which counter must count it.
     - minor
     - The WTS row lists the register that follows the constant in progress
       beside the bank-write holding register.
     - wts (every bit of ``u_chain_reg`` flipped between the bytes of a
       constant, one WTS event each), top_upset_flops
