=======================================
Event generator, egress and market data
=======================================

Execution reports and market-data events leave the core through three units.
``lme_evgen`` routes each report to its gateway and stages it, ``lme_egress``
(one per gateway) buffers reports and sends them as 48-byte records on the
gateway's 64-bit stream, and ``lme_mdtx`` numbers market-data records per
instrument and sends them on the 128-bit stream. The write sides of the event
generator and the transmitter are in the core domain and change state only in
a cycle with ``i_core_en`` high. The egress has no core enable and takes a
report in any cycle, because the event generator's queues drain while the core
is held. The stream sides run freely.

Event generator
===============

In one core cycle the event generator takes up to one dispatcher report, two
match reports and one market-data event. A report goes to ``rpt.port`` when
``route_by_port`` is set, and otherwise to the home gateway of its
participant. Within a gateway the order is the dispatcher report, then match
report 0, then match report 1 of the same core cycle, then those of later
cycles.

The home table holds one gateway number per participant. It is kept three
times, once for each report slot, and each copy is split into an even and an
odd bank so that the sweep after reset sets two entries to gateway 0 in every
cycle (``NUM_PARTICIPANTS / 2`` cycles). ``i_home_wr_*`` writes all copies in
the cycle of the take. Reports taken in that same cycle read the old value,
and reports of later cycles read the new one.

A report is looked up in the cycle it is taken and enters its gateway's
staging queue in the next core cycle. Each gateway has a queue of eight
reports that accepts three in a cycle. The queue's head is offered to
``lme_egress`` whenever that gateway's room is high, one report a cycle. The
queues drain in every cycle, with or without ``i_core_en``, because a queue
that waited for the core would hold the core for good once it filled.

``o_room`` is high when every queue has space for the reports in the lookup
stage and three more, and ``i_md_room`` is high. The enable follows the room
one cycle later, so this covers the stage and the next taken cycle. Market-data
events pass through one register to ``lme_mdtx``.

=====================  ==========  ==================================================
port                   dir         meaning
=====================  ==========  ==================================================
i_core_en              in          core advance enable
i_disp_rpt_valid/rpt   in          report of the dispatcher, first in gateway order
i_match_rpt_valid/rpt  in          two match reports, rpt[0] before rpt[1]
i_md_valid/md          in          market-data event
i_home_wr_valid/...    in          home gateway write at the take
o_gw_valid/rpt         out         report for gateway g, taken in any cycle
i_gw_room              in          gateway g's egress can take a report
o_md_valid/md          out         market-data event, core domain
i_md_room              in          room of the market-data transmitter
o_room                 out         room for two core cycles of worst case
o_init_done            out         home table swept
=====================  ==========  ==================================================

Egress
======

Each gateway's egress holds ``REPORT_DEPTH`` reports in an SRAM FIFO behind a
four-entry flop FIFO. The single-port RAM does one access a cycle, so while it
holds reports it cannot take a report in every cycle and send one in every six.
The flop FIFO absorbs that difference, and its fill lowers the room. ``o_room``
is high when the flop FIFO holds at most two reports and at least eight entries
are free in all.

The serializer packs a report into the ``report_wire_t`` image and sends it in
six beats, byte 0 in bits [7:0] of beat 0, with ``o_tx_tlast`` on the sixth.
The next report is loaded in the cycle the sixth beat transfers, so reports
leave back to back, one every six cycles.

``i_link_up`` is registered once, so it takes effect one cycle later. While the
link is down:

* a report offered to the egress is discarded at once,
* the buffer is drained at one report a cycle without sending,
* a report whose first beat has already been sent is cut: ``o_tx_tvalid``
  falls without ``o_tx_tlast`` and the report is counted as discarded, and
* reports still buffered when the link comes back are drained before any new
  report is sent, so the gateway never sees a report from before the drop.

``o_discard`` pulses once for each discarded report. A discard of an offered
report and a cut can fall in the same cycle, and the second pulse then
follows in the next cycle. ``o_tx_tvalid`` is never high while the registered
link state is low, and a report is never resumed after a cut.

=============  ===  ==========  ==================================================
port           dir  width       meaning
=============  ===  ==========  ==================================================
i_clk          in   1           clock
i_rst_n        in   1           synchronous reset, active low
i_valid        in   1           report from the event generator, taken in any cycle
i_rpt          in   report_t    the report
o_room         out  1           the egress can take a report
i_link_up      in   1           the gateway's link is up
o_tx_tvalid    out  1           gateway stream valid
i_tx_tready    in   1           gateway stream ready
o_tx_tdata     out  64          beat, byte 0 in bits [7:0]
o_tx_tlast     out  1           last beat of a report
o_discard      out  1           one pulse for each discarded report
=============  ===  ==========  ==================================================

Market-data transmitter
=======================

The transmitter keeps one 32-bit sequence number for each instrument, two to a
word of a ``lme_ram_1r1w``, cleared by a sweep of ``(NUM_INSTRUMENTS + 1) / 2``
cycles after reset. An event reads its word in the core cycle it is taken and
writes the incremented word in the next core cycle, when the record image is
also built. The word written in the previous core cycle is forwarded, so
back-to-back events of one instrument, or of the other instrument of the word,
are numbered without a gap. The first record of every instrument carries 1.

The record is the ``md_wire_t`` image. ``word_a`` to ``word_d`` are the event's
``qty_a`` to ``qty_d``, ``word_c`` and ``word_d`` only for the three-beat
records (trade and auction), and every other word is zero. Records are buffered
in an SRAM FIFO of 256 records behind a four-entry flop FIFO and sent in two or
three 128-bit beats, with ``o_tlast`` on the last. ``o_room`` is high when the
flop FIFO can take the event in the stage and the next taken one, and the
buffer has room for them with a margin of two.

=============  ===  ==========  ==================================================
port           dir  width       meaning
=============  ===  ==========  ==================================================
i_clk          in   1           clock
i_rst_n        in   1           synchronous reset, active low
i_core_en      in   1           advance enable of the core domain
i_valid        in   1           market-data event, taken with ``i_core_en``
i_md           in   md_event_t  the event
o_room         out  1           room for the event in the stage and the next one
o_tvalid       out  1           market-data stream valid
i_tready       in   1           market-data stream ready
o_tdata        out  128         beat of a record
o_tlast        out  1           last beat of a record
o_init_done    out  1           sequence numbers swept
=============  ===  ==========  ==================================================

Latency
=======

From the core cycle that takes a report to the first beat on an idle gateway
is six cycles: lookup, staging queue, egress flop FIFO, two cycles through the
SRAM FIFO, serializer. A market-data event given to the event generator
reaches its first beat in six cycles as well. Both figures are printed by
``make test TESTS=out_rate``.

Verification
============

``dv/unit/out/tb_lme_out.sv`` connects the event generator to every egress and
to the transmitter, with an enable register fed by their rooms and random
holds, as the core controller does. It checks every report and record byte by
byte against images built from the byte tables of the specification, the
order per gateway, ``md_seq`` per instrument, and that every report is either
sent or counted as discarded. Report fields are random, the report type
included, and one report in eight that is routed by participant is a
TRIGGERED report (rpt_type 8). No unit looks at the report type, so a
TRIGGERED report reaches its participant's home gateway like any other, and
every test but ``out_rate`` must deliver at least one. In every taken cycle
of ``out_worst`` it gives three reports, mostly to one gateway, and a
market-data event, so the room is
checked by the units' overflow assertions. ``out_link`` drops links at random
in mid-traffic, ``out_reset`` resets in mid-traffic and takes a full cycle of
input in the first cycle after the sweep, and ``out_rate`` checks the latency
and that a backlog leaves at exactly six cycles per report. Three tests start a
unit from a random state. All run with ``make test GROUPS=out`` and with
``SIM=verilator``.
