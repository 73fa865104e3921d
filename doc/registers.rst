Registers
=========

APB4 slave, 32-bit registers, 4 KiB window, in the host clock domain (bridged into the core
domain by ``idn_apb_cdc``). PSLVERR on an unmapped address. Byte strobes are honoured.
Offsets are ``idn_enc_pkg::REG_*``; ``sw/idn_regs.h`` has the same map for firmware.
Timings and tables may be changed only while the block is idle (``STATUS.IDLE``).

=========== ================== ==== ========= =============================================
offset      name               type reset     fields
=========== ================== ==== ========= =============================================
0x000       ID                 RO   IDNF      0x464E4449
0x004       CFG_INFO           RO   config    [3:0] channels [7:4] dies per channel
                                              [11:8] m-10 [15:12] log2 tags [22:16] t_max
                                              [31:24] codec lanes
0x008       CTRL               RW   0         [0] enable [1] scramble [2] suspend enable
                                              [3] wait on R/B instead of status polling
0x00C       STATUS             RO             [0] idle
0x010       ERR_CAUSE          W1C  0         [0] doorbell past ring size [1] AXI error on
                                              a descriptor fetch [2] AXI error on a
                                              completion write
0x014       IRQ_STATUS         W1C  0         [0] completion (coalesced) [1] error (any
                                              ERR_CAUSE bit; clears with ERR_CAUSE)
0x018       IRQ_ENABLE         RW   0         [0] completion [1] error
0x01C       IRQ_COAL           RW   1         [7:0] completions per interrupt (0 as 1)
                                              [31:8] time-out in core cycles from the first
                                              unsignalled completion (0: off)
0x020       ABORT              WO             [7:0] tag: abort that command
0x024       ERASED_THRESH      RW   64        zero bits at or below which a sector is erased
0x028       SCRAMBLE_KEY       RW   0x5A5A    scrambler key
0x02C       POLL_INTERVAL      RW   64        core cycles between status polls
0x030       TIMEOUT_READ       RW   200000    core cycles
0x034       TIMEOUT_PROG       RW   1000000   core cycles
0x038       TIMEOUT_ERASE      RW   4000000   core cycles
0x03C       TIMEOUT_MISC       RW   200000    reset, features; core cycles
0x040       T_WC               RW   2         command/address cycle spacing
0x044       T_ADL              RW   8         address to data in
0x048       T_WHR              RW   8         command to read data
0x04C       T_RHW              RW   8         read data to next command
0x050       T_WB               RW   8         confirm command to first poll
0x054       T_CCS              RW   8         change column to data
0x058       T_RR               RW   4         ready to first read strobe
0x05C       T_FEAT             RW   400       feature parameters to next command
0x060       T_DBSY             RW   200       two-plane dummy busy
0x080+16r   RING_BASE_LO(r)    RW   0         ring r base [31:6] (64-byte aligned)
0x084+16r   RING_BASE_HI(r)    RW   0         ring r base [47:32]
0x088+16r   RING_SIZE(r)       RW   0x104     [3:0] log2 entries (1..12) [15:8] weight
0x08C+16r   DOORBELL(r)        RW   0         new tail index; a value past the ring size
                                              is ignored and sets ERR_CAUSE[0]
0x0C0       CPL_BASE_LO        RW   0         completion ring base [31:6]
0x0C4       CPL_BASE_HI        RW   0         completion ring base [47:32]
0x0C8       CPL_SIZE           RW   4         [3:0] log2 entries (1..12)
0x0CC       CPL_HEAD           RW   0         index of the next completion firmware reads
0x0D0       CPL_TAIL           RO             index of the next completion the block writes
0x0E0+4r    RING_HEAD(r)       RO             next descriptor the block fetches from ring r
0x100+4i    OPCODE(i)          RW   ONFI      [7:0] opcode [8] valid; index i is
                                              ``idn_enc_pkg::opc_idx_e``: reset FFh, read ID
                                              90h, read status 70h, read 00h/30h, cache read
                                              31h/3Fh, two-plane read 32h, change read column
                                              05h/06h/E0h, program 80h/10h, two-plane 11h,
                                              cache program 15h, change write column 85h,
                                              erase 60h/D0h, two-plane erase D1h, set and get
                                              features EFh/EEh; suspend and resume: no
                                              default (invalid)
0x180       RETRY_FEAT         RW   0         [7:0] read-retry feature address [8] valid
                                              (no default)
0x184       RETRY_DEFAULT      RW   0         P1..P4 written after a retried read
0x1C0+4i    RETRY_TABLE(i)     RW   0         P1..P4 of retry entry i (16 entries)
0x200       STAT_CPL           RO   0         completions written
0x204       STAT_CORR          RO   0         corrected bits, total
=========== ================== ==== ========= =============================================
