Architecture
============

Idaho-NFC is the NAND flash back end of an SSD controller: firmware posts physical read,
program and erase descriptors into four submission rings in host memory; the block schedules
them across its dies, moves data between host memory (AXI4 master) and flash (one digital
PHY interface per channel), encodes and corrects every sector with a BCH code of per-command
capability t, recovers what it can and writes 16-byte completions out of order by tag.

Block diagram
-------------

::

        host domain (hclk, 500 MHz)  |  core domain (clk, 400 MHz)
                                     |
   APB4 ---- idn_apb_cdc ------------+--> idn_regfile --regs--> all units
   irq_cpl, irq_err <--- idn_sync ---+--- (coalescing, error causes)
                                     |
   AXI4 <--- idn_axi_cdc <-----------+--- idn_dma <--jobs--> idn_frontend
   (master)  (async FIFO per channel)|      |  ^              | fetch, tag table, ctrl,
                                     |      v  |              | recovery, completions
                                     |   idn_bufmgr  <--------+---- frames (alloc/free)
                                     |   banked sector SRAM   |
                                     |   ^    ^    ^          v
                                     |   |    |    |      idn_die_sched (queues, CAM,
                                     |   |    |    |          two-plane, suspend)
                                     |   |    |    |          | nand_op per channel
                                     |   |    |    |          v
                                     |   |  idn_codec       idn_chan_seq x C
                                     |   |  lanes, KES pool,  | phy_op
                                     |   |  Chien, corr       v
                                     |   +------------- idn_phy_adapter x C
                                     |                 (scrambler, packing, credits)
                                     |                        |
                                     |                 NAND PHY interface x C

Clock domains and crossings
---------------------------

* Core clock ``clk_i`` (400 MHz): every unit.
* Host clock ``hclk_i`` (500 MHz): the AXI4 master port and the APB4 slave port only.
* Crossings, all through ``rtl/common`` cells: ``idn_axi_cdc`` (one ``idn_fifo_async`` per AXI
  channel), ``idn_apb_cdc`` (``idn_hs_sync`` carrying the APB request and response), the
  interrupt lines (``idn_sync``, levels), the R/B pins (``idn_sync`` in each PHY adapter), and
  the reset synchronizers (``idn_rst_sync``, one per domain).

Data flow of a read
-------------------

1. Firmware writes descriptors into a ring and the tail into its doorbell register.
2. ``idn_fe_fetch`` picks a ring by weighted round-robin and fetches up to
   ``desc_prefetch`` descriptors in one DMA read; ``idn_fe_ctrl`` validates each and enters
   it in the tag table.
3. The front end sends a ``sched_cmd_t`` to ``idn_die_sched``, which queues it per die,
   merges two-plane pairs, and dispatches it to the die's channel sequencer when the block
   CAM shows no earlier operation on the same block.
4. ``idn_chan_seq`` issues the read (00h, address, 30h), polls status until the die is
   ready, reserves a frame in the buffer, and streams each selected sector (change read
   column, then data out) through ``idn_phy_adapter``, which descrambles the bytes and writes
   them into the frame's slots, counting zero bits for erased detection.
5. Each sector becomes a decode job: a codec lane reads it from the buffer and computes
   syndromes and the CRC; the solver pool finds the error locator; a Chien engine finds the
   error positions; ``idn_corr`` flips the bits in the buffer, updates the CRC and reports
   the sector's status.
6. The front end copies each good sector to the host through the scatter list
   (``idn_dma``), frees the frame when all are done, retries failed sectors through the
   read-retry table if the descriptor allows, and writes the completion.

Data flow of a program
----------------------

1. After validation the front end reserves a frame, copies each sector from the host into
   its slot (``DMA_H2B``), and sends an encode job per sector: a lane reads the data, adds
   the metadata and CRC and writes the parity behind them.
2. When all sectors are encoded the command goes to the die scheduler; the sequencer sends
   80h, the address, the sectors (scrambled by the adapter) and 10h (11h/10h for two
   planes), frees the frame as soon as the data is sent, and polls status for the result.

Frame reservation: a read takes its frames in the sequencer after tR, a program holds its
frame from the front end until its data is sent, and a program can wait in its die's queue
behind a read of the same die. If programs held every frame, such a read would never get
one. ``idn_top`` therefore passes the front end's frame request only while the frames of
programs not yet dispatched to a sequencer (from the grant to the front end until a program
op carrying the frame leaves the die scheduler, or any port releases it) number fewer than
``num_frames - (num_channels + 1)`` (at least one): the reads keep ``num_channels + 1``
frames, one more than the sequencers can pin with half-allocated two-plane reads (a
channel keeps its allocation turn for a two-plane read's second frame). That is 15 of 24
frames datacenter and 1 of 4 boot. A dispatched program sends its data and releases its
frame without waiting for any read, so it is not counted.

Bandwidth budget (datacenter)
-----------------------------

Figures in bytes per core cycle (400 MHz). t = 40: a sector codeword is 1,040 + 70 = 1,110
bytes for 1,024 data bytes.

==================== ============================ ============= ===================
resource             capacity                     need          bound on the figure
==================== ============================ ============= ===================
DQ buses             8 x 4 B = 32 B codeword      26 B data     32 x 1024 / 1110 =
                                                  (reads)       29.5; with ~12 cycles
                                                                of column change per
                                                                278-cycle sector: 28.3
codec lanes          4 x 64 bits = 32 B codeword  26 B data     29.5 (139 cycles per
                                                                t = 40 sector per lane)
solver pool          4 solvers, <= 2 cycles per   1 sector per  ~4 sectors per 90
                     iteration                    39 cycles     cycles: 45 B
Chien engines        4 x 64 positions per cycle   8,880 bits    29.5 (35 cycles per
                                                  per sector    sector)
buffer               4 banks x 64 B per cycle     ~1.5 words    256 B, 37 % busy
AXI (host)           64 B x 500 MHz = 80 B per    26 B          16 writes x 1 KiB in
                     core cycle                                 flight over 100
                                                                cycles: 160 B
programs             DQ in 29.5 B; 24 frames      24 B from     29.5 (bus limited:
                     (16 KiB)                     AXI           8,880 cycles per
                                                                two-plane page)
==================== ============================ ============= ===================

The read figure (26 bytes per cycle) needs the DQ buses about 92 % busy and the lanes about
88 % busy; the margins are thin and the top-level figure tests measure them. Each figure's
measured value is in the README with the make target that measured it.

Sector layout
-------------

See doc/interfaces.rst ("Sector layout, buffer and flash"): a sector stride on flash and a
buffer slot are 1,216 bytes (datacenter) holding data, 12 metadata bytes, the CRC-32 and
the parity of the sector's t; a frame is one page of slots.
