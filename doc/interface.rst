Lignite-IOMMU interface specification
=====================================

Lignite-IOMMU translates the DMA traffic of four AXI4 masters through
RISC-V two-stage page tables. Each upstream port ``sN_axi`` feeds one
translation buffer unit, which forwards translated transactions on the
matching downstream port ``mN_axi``. The block reads its page tables,
device directory and command queue, and writes its fault records, MSI
writes and accessed/dirty updates, through one 64-bit walker port
``mw_axi``. Software programs it through an APB4 register port. This
document defines what is seen at these ports and registers. It is the
reference for the transaction-level model and the tests.

All numbers in this document are decimal unless written with a ``0x``
prefix or as a SystemVerilog literal. A cycle is one period of ``clk_i``.
Cycle 0 of a transaction is the cycle in which its address handshake
completes.

Top-level ports and parameters
------------------------------

The top module is ``lgn_iommu``. All ports are flat and named so that
an AXI agent finds them by prefix (``s0_axi``, ``m0_axi``, ``mw_axi``).
Every input is sampled on the rising edge of ``clk_i``.

Parameters
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 10 15 60

   * - Parameter
     - Default
     - Legal values
     - Meaning
   * - ``ID_WIDTH``
     - 8
     - 1 to 8
     - Width of the AXI ID on the upstream and downstream ports. IDs
       pass from an upstream port to its downstream port unchanged.

The sizes below are those of the shipped configuration, and they are
the only sizes that this specification defines. The CAP register
reports them where software needs them. The unit sizes are also
parameters of ``lgn_iommu``, which the project's own checks (lint,
elaboration, some test suites and the layout of single units) set below
their defaults. A reduced configuration is not specified, and every
limit in this document, the 32 places and 16 miss-buffer entries of a
port and the pin limits included, is that of the shipped sizes.

.. list-table::
   :header-rows: 1
   :widths: 45 15 40

   * - Size
     - Value
     - Note
   * - Translation ports
     - 4
     -
   * - Upstream address width
     - 64
     - Non-canonical addresses are faulted.
   * - Downstream and walker-port address width (PA)
     - 48
     - PPN is 36 bits.
   * - Guest physical address width
     - 41 (Sv39x4), 50 (Sv48x4)
     -
   * - Upstream and downstream data width
     - 128
     -
   * - Walker-port data width
     - 64
     -
   * - AxUSER width
     - 36
     - Process ID in bits 35:16, device ID in bits 15:0.
   * - Device ID, process ID, VMID, ASID
     - 16, 20, 16, 16 bits
     -
   * - Micro-TLB entries per port
     - 32
     -
   * - Main TLB
     - 2,048 entries, 4-way, plus 16 superpage entries
     -
   * - Concurrent page-table walks
     - 8
     -

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - The only clock (384 MHz).
   * - ``rst_ni``
     - in
     - 1
     - Synchronous reset, active low. It is asserted and deasserted
       synchronously to ``clk_i``.
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, the OR of the enabled IRQ_STATUS bits that are
       not sent as MSI.
   * - ``qreqn_i``
     - in
     - 1
     - Q-channel quiesce request, active low. Asynchronous, synchronized
       inside by two flops.
   * - ``qacceptn_o``
     - out
     - 1
     - Q-channel accept, active low.
   * - ``qdeny_o``
     - out
     - 1
     - Q-channel deny.
   * - ``qactive_o``
     - out
     - 1
     - Q-channel activity indication (see `Q-channel`_). This output is
       one of the exceptions to the rule that outputs come straight
       from a flop (see `Q-channel`_).

Upstream ports
~~~~~~~~~~~~~~

Each of the four upstream ports is an AXI4 slave with prefix
``s0_axi`` to ``s3_axi``. The table gives the signal suffix (for
example ``s2_axi_araddr``).

.. list-table::
   :header-rows: 1
   :widths: 18 8 14 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``awid``
     - in
     - ID_WIDTH
     - Write ID, passed downstream unchanged.
   * - ``awaddr``
     - in
     - 64
     - Virtual address (or guest physical address in stage-2-only mode).
   * - ``awlen``
     - in
     - 8
     - Passed downstream unchanged.
   * - ``awsize``
     - in
     - 3
     - Passed downstream unchanged.
   * - ``awburst``
     - in
     - 2
     - Passed downstream unchanged.
   * - ``awlock``
     - in
     - 1
     - Passed downstream unchanged.
   * - ``awcache``
     - in
     - 4
     - Passed downstream unchanged.
   * - ``awprot``
     - in
     - 3
     - Bit 0 privileged, bit 2 instruction. Passed downstream unchanged.
   * - ``awqos``
     - in
     - 4
     - Passed downstream unchanged.
   * - ``awregion``
     - in
     - 4
     - Passed downstream unchanged.
   * - ``awuser``
     - in
     - 36
     - Process ID in bits 35:16, device ID in bits 15:0. Passed
       downstream unchanged.
   * - ``awvalid``, ``awready``
     - in, out
     - 1
     - Write address handshake.
   * - ``wdata``
     - in
     - 128
     - Write data.
   * - ``wstrb``
     - in
     - 16
     - Write strobes.
   * - ``wlast``
     - in
     - 1
     - Last write beat.
   * - ``wvalid``, ``wready``
     - in, out
     - 1
     - Write data handshake.
   * - ``bid``
     - out
     - ID_WIDTH
     - Write response ID.
   * - ``bresp``
     - out
     - 2
     - Downstream response, or SLVERR (``2'b10``) for a terminated write.
   * - ``buser``
     - out
     - 1
     - Page-request hint (BUSER[0]), see `Local error responses`_.
   * - ``bvalid``, ``bready``
     - out, in
     - 1
     - Write response handshake.
   * - ``arid`` .. ``aruser``
     - in
     - as AW
     - Read address, with the same fields and meaning as the AW channel
       (``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``,
       ``arlock``, ``arcache``, ``arprot``, ``arqos``, ``arregion``,
       ``aruser``).
   * - ``arvalid``, ``arready``
     - in, out
     - 1
     - Read address handshake.
   * - ``rid``
     - out
     - ID_WIDTH
     - Read data ID.
   * - ``rdata``
     - out
     - 128
     - Read data, zero in a local error burst.
   * - ``rresp``
     - out
     - 2
     - Downstream response, or SLVERR for a terminated read.
   * - ``ruser``
     - out
     - 1
     - Page-request hint (RUSER[0]), see `Local error responses`_.
   * - ``rlast``
     - out
     - 1
     - Last read beat.
   * - ``rvalid``, ``rready``
     - out, in
     - 1
     - Read data handshake.

Page-request channels
~~~~~~~~~~~~~~~~~~~~~

Each upstream port *p* has a page-request input channel with prefix
``sp_prq`` and a page-response output channel with prefix ``sp_prs``
(for example ``s2_prq_addr``). Both use a valid/ready handshake with the
AXI rules. A valid, once high, stays high with its payload unchanged
until the handshake completes. The use of the channels is given in
`Page requests`_.

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Suffix
     - Dir
     - Width
     - Description
   * - ``prq_valid``, ``prq_ready``
     - in, out
     - 1
     - Page-request handshake.
   * - ``prq_did``
     - in
     - 16
     - Device ID.
   * - ``prq_pid``
     - in
     - 20
     - Process ID.
   * - ``prq_pid_valid``
     - in
     - 1
     - The process ID is valid.
   * - ``prq_read``, ``prq_write``, ``prq_exec``, ``prq_priv``
     - in
     - 1 each
     - Access that faulted: read, write, instruction fetch, privileged.
   * - ``prq_addr``
     - in
     - 52
     - Page address, bits 63:12 of the virtual address.
   * - ``prq_group``
     - in
     - 9
     - Page-request group index.
   * - ``prq_last``
     - in
     - 1
     - Last request of its group.
   * - ``prs_valid``, ``prs_ready``
     - out, in
     - 1
     - Page-response handshake.
   * - ``prs_did``, ``prs_pid``, ``prs_pid_valid``
     - out
     - 16, 20, 1
     - Device ID, process ID and its valid bit.
   * - ``prs_group``
     - out
     - 9
     - Page-request group index.
   * - ``prs_code``
     - out
     - 4
     - Response code: 0 success, 1 invalid request, 15 response failure.

Downstream ports
~~~~~~~~~~~~~~~~

Each downstream port is an AXI4 master with prefix ``m0_axi`` to
``m3_axi`` and the same signals as its upstream port, with the
directions reversed. The differences are listed below. Every field not
listed passes unchanged from the upstream transaction, and the W, R and
B payloads pass unchanged in both directions.

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Signal
     - Width
     - Description
   * - ``awaddr``, ``araddr``
     - 48
     - Physical address. Bits below the page size of the translation
       are the upstream address bits.
   * - ``awuser``, ``aruser``
     - 36
     - Upstream AxUSER, unchanged.
   * - ``awid``, ``arid``, ``bid``, ``rid``
     - ID_WIDTH
     - Upstream IDs, unchanged.

Walker port
~~~~~~~~~~~

The walker port ``mw_axi`` is an AXI4 master with the AXI5 AWATOP
signal added. It carries every memory access that the block makes for
itself.

.. list-table::
   :header-rows: 1
   :widths: 25 8 8 59

   * - Signal
     - Dir
     - Width
     - Description
   * - ``awid``, ``bid``, ``arid``, ``rid``
     - out, in, out, in
     - 4
     - Transaction IDs (see `Walker-port transactions`_).
   * - ``awaddr``, ``araddr``
     - out
     - 48
     - System physical address.
   * - ``awlen``, ``arlen``
     - out
     - 8
     - Burst length.
   * - ``awsize``, ``arsize``
     - out
     - 3
     - ``3'b011`` (8 bytes), or ``3'b010`` for an MSI write.
   * - ``awburst``, ``arburst``
     - out
     - 2
     - INCR, or WRAP for some AtomicCompare transactions.
   * - ``awlock``, ``arlock``
     - out
     - 1
     - Always 0.
   * - ``awcache``, ``arcache``
     - out
     - 4
     - Always ``4'b0010`` (normal, non-cacheable, modifiable).
   * - ``awprot``, ``arprot``
     - out
     - 3
     - Always ``3'b011`` (privileged, non-secure, data).
   * - ``awatop``
     - out
     - 6
     - ``6'b110001`` (AtomicCompare) for an accessed/dirty update, else 0.
   * - ``awvalid``, ``awready``
     - out, in
     - 1
     - Write address handshake.
   * - ``wdata``, ``wstrb``, ``wlast``
     - out
     - 64, 8, 1
     - Write data.
   * - ``wvalid``, ``wready``
     - out, in
     - 1
     - Write data handshake.
   * - ``bresp``
     - in
     - 2
     - SLVERR or DECERR is an error response.
   * - ``bvalid``, ``bready``
     - in, out
     - 1
     - Write response handshake.
   * - ``arvalid``, ``arready``
     - out, in
     - 1
     - Read address handshake.
   * - ``rdata``, ``rresp``, ``rlast``
     - in
     - 64, 2, 1
     - Read data, including the original value returned by an
       AtomicCompare.
   * - ``rvalid``, ``rready``
     - in, out
     - 1
     - Read data handshake.

Register port
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``apb_paddr``
     - in
     - 12
     - Byte address. Bits 1:0 are ignored.
   * - ``apb_psel``
     - in
     - 1
     - Select.
   * - ``apb_penable``
     - in
     - 1
     - Access phase.
   * - ``apb_pwrite``
     - in
     - 1
     - Write when 1.
   * - ``apb_pwdata``
     - in
     - 32
     - Write data.
   * - ``apb_pstrb``
     - in
     - 4
     - Write strobes. Only ``4'b1111`` is accepted.
   * - ``apb_pprot``
     - in
     - 3
     - Ignored.
   * - ``apb_pready``
     - out
     - 1
     - High in the first access-phase cycle of every transfer (no wait
       states) outside reset.
   * - ``apb_prdata``
     - out
     - 32
     - Read data, valid while ``apb_pready`` is high on a read.
   * - ``apb_pslverr``
     - out
     - 1
     - Error response (see `Register access rules`_).

Memory formats
--------------

Every structure in memory is little-endian. DWn names the 64-bit
doubleword at byte offset 8n of a structure. A reserved field must be
zero. A set reserved bit in a directory entry, device context or
process-table entry is a configuration fault of that structure (see
`Cause codes`_), and in a command it makes the command illegal.

Device directory
~~~~~~~~~~~~~~~~

CTRL.DIR_MODE selects how a device ID finds its device context. In OFF
mode every transaction is terminated and no record is written. In BARE
mode every transaction bypasses translation. In TWO_LEVEL mode the
directory is read from memory at DDT_BASE, an 8 KiB aligned system
physical address.

The level-1 table holds 1,024 entries of 8 bytes and is indexed by
DID[15:6]. Entry *i* is at DDT_BASE + 8 *i*.

.. list-table:: Level-1 directory entry
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 0
     - V
     - Entry valid. V=0 gives cause DDT_INVALID.
   * - 9:1
     - reserved
     -
   * - 45:10
     - LEAF_PPN
     - Physical page number of the 4 KiB leaf table.
   * - 63:46
     - reserved
     -

The leaf table holds 64 device contexts of 64 bytes, indexed by
DID[5:0]. Context *j* is at LEAF_PPN x 4096 + 64 *j*.

Device context
~~~~~~~~~~~~~~

.. list-table:: Device context (64 bytes)
   :header-rows: 1
   :widths: 10 10 15 65

   * - DW
     - Bits
     - Field
     - Meaning
   * - 0
     - 0
     - V
     - Context valid. V=0 gives cause CTX_INVALID.
   * - 0
     - 3:1
     - MODE
     - 0 FAULT_ALL, 1 BYPASS, 2 S1, 3 S2, 4 NESTED. Values 5 to 7 are a
       misconfiguration.
   * - 0
     - 4
     - S1_FMT
     - Stage-1 format: 0 Sv39, 1 Sv48.
   * - 0
     - 5
     - S2_FMT
     - Stage-2 format: 0 Sv39x4, 1 Sv48x4.
   * - 0
     - 6
     - ADE
     - 1 lets the walker set A and D bits by AtomicCompare. 0 makes a
       clear A bit, or a clear D bit on a write, a page fault.
   * - 0
     - 7
     - STALL
     - 1 stalls a faulted transaction until a RESUME, 0 terminates it.
   * - 0
     - 8
     - SUPPRESS
     - 1 writes no fault record for walker faults, which then terminate.
   * - 0
     - 9
     - PIDE
     - 1 selects a process-table entry by the process ID.
   * - 0
     - 10
     - SUM
     - 1 lets privileged accesses use stage-1 pages with U=1.
   * - 0
     - 15:11
     - PT_SIZE
     - The process table holds 2^PT_SIZE entries. Values above 20 are a
       misconfiguration.
   * - 0
     - 31:16
     - VMID
     - Virtual machine ID. It also separates devices in S1 mode.
   * - 0
     - 47:32
     - ASID
     - Address-space ID, used when PIDE=0.
   * - 0
     - 48
     - PRE
     - 1 enables page requests. Stage-1 and guest-page faults of demand
       transactions then end with the page-request hint and no record
       (see `Page requests`_).
   * - 0
     - 63:49
     - reserved
     -
   * - 1
     - 35:0
     - S1_ROOT_PPN
     - Stage-1 root table page, used when PIDE=0. A guest physical page
       number in NESTED mode.
   * - 1
     - 63:36
     - reserved
     -
   * - 2
     - 35:0
     - S2_ROOT_PPN
     - Stage-2 root table, 16 KiB aligned. Bits 1:0 must be zero in S2
       and NESTED mode, else misconfiguration.
   * - 2
     - 63:36
     - reserved
     -
   * - 3
     - 35:0
     - PT_PPN
     - Process table base, a system physical page number, aligned to
       the table size or to 4 KiB, whichever is larger. A misaligned
       PT_PPN is a misconfiguration when PIDE=1.
   * - 3
     - 63:36
     - reserved
     -
   * - 4 to 7
     - 63:0
     - reserved
     -

Fields that the selected mode does not use are not checked, except the
reserved fields, which are checked in every mode. The S1 and NESTED modes
read S1_FMT, the S2 and NESTED modes read S2_FMT and S2_ROOT_PPN, and
PIDE, PT_SIZE, PT_PPN, ASID and S1_ROOT_PPN matter only where stage 1 is
used.

Process-table entry
~~~~~~~~~~~~~~~~~~~

When PIDE=1 the process ID selects entry *i* = PID of the process table,
at PT_PPN x 4096 + 16 *i*. A PID of 2^PT_SIZE or more gives cause
PT_INVALID without a memory read. The table is read at system physical
addresses in every mode.

.. list-table:: Process-table entry (16 bytes)
   :header-rows: 1
   :widths: 10 10 15 65

   * - DW
     - Bits
     - Field
     - Meaning
   * - 0
     - 0
     - V
     - Entry valid. V=0 gives cause PT_INVALID.
   * - 0
     - 15:1
     - reserved
     -
   * - 0
     - 31:16
     - ASID
     - Address-space ID of the process.
   * - 0
     - 63:32
     - reserved
     -
   * - 1
     - 35:0
     - S1_ROOT_PPN
     - Stage-1 root table page (a guest physical page number in NESTED
       mode).
   * - 1
     - 63:36
     - reserved
     -

Page-table entries
~~~~~~~~~~~~~~~~~~

Stage 1 uses the RISC-V Sv39 and Sv48 formats and stage 2 the Sv39x4
and Sv48x4 formats, with 8-byte entries. The walker uses the PTE fields
as follows.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Use
   * - 0
     - V
     - V=0 is a page fault of the stage.
   * - 1, 2, 3
     - R, W, X
     - R=W=X=0 points to the next level. W=1 with R=0 is a page fault.
       Otherwise the entry is a leaf.
   * - 4
     - U
     - Checked against the access privilege (see `Permissions`_).
   * - 5
     - G
     - Stage-1 global. A G bit on a non-leaf entry makes every leaf
       below it global. Ignored at stage 2.
   * - 6
     - A
     - Accessed. Must be 1 on a leaf, or is set by the walker.
   * - 7
     - D
     - Dirty. Must be 1 on a leaf for a write, or is set by the walker.
   * - 9:8
     - RSW
     - Ignored.
   * - 53:10
     - PPN
     - Where the PPN is a system physical page (every stage-2 entry, and
       stage-1 entries in S1 mode), bits 53:46 must be zero, else page
       fault of the stage. A stage-1 PPN in NESTED mode is a guest
       physical page and is checked against the GPA range at stage 2.
   * - 63:54
     - reserved
     - Must be zero (Svpbmt and Svnapot are not implemented).

A non-leaf entry must have A, D and U clear. A set A, D or U bit on a
non-leaf entry is a page fault of the stage, and so is a set reserved
bit.

Commands
~~~~~~~~

A command is 16 bytes. DW0[7:0] holds the opcode. Every field that the
table does not name is reserved, and a set reserved bit makes the
command illegal, as does an opcode not listed.

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Opcode
     - Name
     - Fields
   * - 0x01
     - INVAL_VA
     - DW0[8] ASID_VALID, DW0[31:16] VMID, DW0[47:32] ASID,
       DW1[63:12] VA page (DW1[11:0] reserved).
   * - 0x02
     - INVAL_GPA
     - DW0[31:16] VMID, DW1[63:12] GPA page (DW1[11:0] reserved).
   * - 0x03
     - INVAL_ASID
     - DW0[31:16] VMID, DW0[47:32] ASID.
   * - 0x04
     - INVAL_VMID
     - DW0[31:16] VMID.
   * - 0x05
     - INVAL_CTX
     - DW0[8] PID_VALID, DW0[31:16] DID, DW0[51:32] PID.
   * - 0x06
     - INVAL_ALL
     - No fields.
   * - 0x07
     - PIN
     - DW0[8] WRITE, DW0[9] PID_VALID, DW0[31:16] DID, DW0[51:32] PID,
       DW1[63:12] VA page (DW1[11:0] reserved).
   * - 0x08
     - RESUME
     - DW0[8] RETRY (1 retry the translation, 0 terminate),
       DW0[21:16] STALL_TAG (port in bits 21:20, miss-buffer slot in
       bits 19:16).
   * - 0x09
     - SYNC
     - DW0[8] MSI, DW0[9] IRQ, DW0[63:32] MSI_DATA, DW1[47:2] MSI
       address (DW1[1:0] and DW1[63:48] reserved).
   * - 0x0A
     - PRGR
     - DW0[9:8] PORT, DW0[10] PID_VALID, DW0[15:12] CODE (0, 1 or 15,
       any other value is illegal), DW0[31:16] DID, DW0[51:32] PID,
       DW0[60:52] GROUP.

A field that a flag turns off (ASID with ASID_VALID=0, PID with
PID_VALID=0, MSI_DATA and the MSI address with MSI=0) is ignored, and
its value is not checked. The semantics are given in
`Commands and SYNC`_.

Fault records
~~~~~~~~~~~~~

A fault record is 32 bytes. Record *k* is at FQ_BASE + 32 *k*.

.. list-table::
   :header-rows: 1
   :widths: 10 10 15 65

   * - DW
     - Bits
     - Field
     - Meaning
   * - 0
     - 7:0
     - CAUSE
     - Cause code.
   * - 0
     - 8
     - WRITE
     - The access was a write.
   * - 0
     - 9
     - EXEC
     - The access was an instruction fetch (AxPROT[2]=1).
   * - 0
     - 10
     - PRIV
     - The access was privileged (AxPROT[0]=1).
   * - 0
     - 11
     - S1_TABLE
     - A guest-page fault on the stage-2 translation of a stage-1 table
       address, or on the write of a stage-1 A/D update.
   * - 0
     - 12
     - STALLED
     - The transaction is stalled and waits for a RESUME with STALL_TAG.
   * - 0
     - 13
     - PIDE
     - The context uses process IDs. PID is meaningful when set.
   * - 0
     - 21:16
     - STALL_TAG
     - Port in bits 21:20, miss-buffer slot in bits 19:16. Zero when
       STALLED=0.
   * - 0
     - 23:22
     - reserved
     - Zero.
   * - 0
     - 39:24
     - DID
     - Device ID from AxUSER.
   * - 0
     - 59:40
     - PID
     - Process ID from AxUSER.
   * - 0
     - 63:60
     - reserved
     - Zero.
   * - 1
     - 63:0
     - IOVA
     - The upstream address with bits 11:0 zero.
   * - 2
     - 63:0
     - GPA
     - For GUEST_PAGE_FAULT, the guest physical address that stage 2
       failed on, with bits 11:0 zero. With S1_TABLE=1 it is the page of
       the stage-1 table entry. The address is recorded whole, also where
       it lies beyond the range of the stage-2 format: in S2 mode it is the
       upstream address, and a GPA that stage 1 produced holds the PPN of
       the stage-1 entry in bits 55:12 (with the low page bits from the
       upstream address for a superpage leaf). Zero for every other cause.
   * - 3
     - 63:0
     - reserved
     - Zero.

PRIV, WRITE, EXEC, DID, PID and IOVA come from the faulting transaction
for every cause, including context faults.

Page-request records
~~~~~~~~~~~~~~~~~~~~

A page-request record is 32 bytes. Record *k* is at PQ_BASE + 32 *k*.
DW2 and DW3 are written as zero.

.. list-table::
   :header-rows: 1
   :widths: 10 10 15 65

   * - DW
     - Bits
     - Field
     - Meaning
   * - 0
     - 0
     - READ
     - ``prq_read`` of the request.
   * - 0
     - 1
     - WRITE
     - ``prq_write`` of the request.
   * - 0
     - 2
     - EXEC
     - ``prq_exec`` of the request.
   * - 0
     - 3
     - PRIV
     - ``prq_priv`` of the request.
   * - 0
     - 4
     - LAST
     - ``prq_last`` of the request.
   * - 0
     - 5
     - PID_VALID
     - ``prq_pid_valid`` of the request.
   * - 0
     - 9:8
     - PORT
     - Upstream port that sent the request.
   * - 0
     - 31:16
     - DID
     - Device ID.
   * - 0
     - 51:32
     - PID
     - Process ID as received, also when PID_VALID=0.
   * - 0
     - 60:52
     - GROUP
     - Page-request group index.
   * - 1
     - 63:12
     - PAGE
     - Page address (VA bits 63:12). Bits 11:0 are zero.

Every bit not listed is zero.

Cause codes
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 20 52 20

   * - Code
     - Name
     - Condition
     - Raised by
   * - 0x01
     - DDT_INVALID
     - Level-1 directory entry with V=0 or a reserved bit set.
     - context stage
   * - 0x02
     - CTX_INVALID
     - Device context with V=0.
     - context stage
   * - 0x03
     - CTX_MISCONFIG
     - Device context with a reserved MODE, PT_SIZE above 20, a
       misaligned S2_ROOT_PPN or PT_PPN, or a reserved bit set.
     - context stage
   * - 0x04
     - PT_INVALID
     - Process-table entry with V=0 or a reserved bit set, or a PID of
       2^PT_SIZE or more.
     - context stage
   * - 0x05
     - DIR_ACCESS
     - Error response on a directory, device-context or process-table
       read.
     - context stage
   * - 0x06
     - FAULT_ALL
     - Context in FAULT_ALL mode.
     - context stage
   * - 0x10
     - S1_PAGE_FAULT
     - Stage-1 page fault: invalid or reserved PTE, permission, A/D with
       ADE=0, misaligned superpage, non-canonical address.
     - walker
   * - 0x11
     - GUEST_PAGE_FAULT
     - The same conditions at stage 2, including a GPA out of range.
     - walker
   * - 0x12
     - ACCESS_FAULT
     - Error response on a page-table read or an A/D update, or a
       bypass address with bits 63:48 not zero.
     - walker, or context stage for bypass

Context-stage faults always terminate the transaction. SUPPRESS=1 in a
device context with V=1 suppresses the records of every fault of that
context, context-stage faults included. A fault for which no valid
device context was read (DDT_INVALID, CTX_INVALID, or DIR_ACCESS on the
directory or context read) is not suppressed. Walker faults stall or
terminate as the context selects (see `Fault queue`_).

Register map
------------

Registers are 32 bits wide at the byte offsets below. Bits not named in
a register read as zero and ignore writes. Access types: RO read only,
RW read and write, W1C write one to clear, WO write only, RC read only
with any write clearing the whole register.

.. list-table::
   :header-rows: 1
   :widths: 9 17 9 12 53

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4C474E01
     - [31:0] identification value.
   * - 0x004
     - CAP
     - RO
     - 0x000803F4
     - [3:0] ports (4), [4] Sv39, [5] Sv48, [6] Sv39x4, [7] Sv48x4,
       [8] ADE supported, [9] page requests supported, [19:16] walk
       slots (8).
   * - 0x008
     - CTRL
     - RW
     - 0x00000010
     - [1:0] DIR_MODE (0 OFF, 1 BARE, 2 TWO_LEVEL). [5:4] PF_DIST, the
       prefetch distance (0 off, 1 one page, 2 two pages). A write of 3
       to either field leaves that field unchanged.
   * - 0x00C
     - VERSION
     - RO
     - 0x00000101
     - [7:0] MINOR, minor release number (1). [15:8] MAJOR, major
       release number (1).
   * - 0x010
     - DDT_BASE_LO
     - RW
     - 0
     - [31:13] directory root address bits 31:13. Bits 12:0 read 0.
   * - 0x014
     - DDT_BASE_HI
     - RW
     - 0
     - [15:0] directory root address bits 47:32.
   * - 0x020
     - CQ_BASE_LO
     - RW
     - 0
     - [31:12] command queue base bits 31:12.
   * - 0x024
     - CQ_BASE_HI
     - RW
     - 0
     - [15:0] command queue base bits 47:32.
   * - 0x028
     - CQ_SIZE
     - RW
     - 0
     - [3:0] log2 of the number of ring entries, 0 to 12. A write of 13
       to 15 leaves the field unchanged.
   * - 0x02C
     - CQ_HEAD
     - RO
     - 0
     - [11:0] index of the next command to retire.
   * - 0x030
     - CQ_TAIL
     - RW
     - 0
     - [11:0] producer index, written by software.
   * - 0x034
     - CQ_CTRL
     - RW
     - 0
     - [0] EN, command queue enable.
   * - 0x038
     - CQ_STATUS
     - RO, W1C
     - 0
     - [0] BUSY (RO), [1] ERR (W1C, clearing it restarts the queue),
       [7:4] ERR_CODE (RO, cleared with ERR: 1 ILLEGAL, 2 FETCH, 3 MSI),
       [9:8] PIN_STATUS of the last PIN (RO: 0 OK, 1 LIMIT, 2 FAULT),
       [10] PRGR_FULL (W1C, a PRGR found its port's response buffer
       full).
   * - 0x040
     - FQ_BASE_LO
     - RW
     - 0
     - [31:12] fault queue base bits 31:12.
   * - 0x044
     - FQ_BASE_HI
     - RW
     - 0
     - [15:0] fault queue base bits 47:32.
   * - 0x048
     - FQ_SIZE
     - RW
     - 0
     - [3:0] log2 of the number of ring entries, 0 to 12. A write of 13
       to 15 leaves the field unchanged.
   * - 0x04C
     - FQ_HEAD
     - RW
     - 0
     - [11:0] consumer index, written by software.
   * - 0x050
     - FQ_TAIL
     - RO
     - 0
     - [11:0] producer index.
   * - 0x054
     - FQ_CTRL
     - RW
     - 0
     - [0] EN, fault queue enable. [1] MSI, fault queue interrupts are
       sent as MSI writes.
   * - 0x058
     - FQ_STATUS
     - W1C
     - 0
     - [0] OVF, a record was lost because the queue was full.
       [1] WERR, a record or fault MSI write had an error response.
   * - 0x060
     - IRQ_STATUS
     - W1C
     - 0
     - [0] SYNC (a SYNC with IRQ=1 completed), [1] CQ_ERR, [2] FAULT (a
       record was written), [3] FQ_OVF, [4] FQ_WERR, [5] PRQ (a
       page-request record was written), [6] PQ_OVF, [7] PQ_WERR,
       [8] PRGR_FULL (a PRGR found its port's response buffer full).
   * - 0x064
     - IRQ_ENABLE
     - RW
     - 0
     - [8:0] enables, one per IRQ_STATUS bit.
   * - 0x068
     - FQ_MSI_ADDR_LO
     - RW
     - 0
     - [31:2] fault MSI address bits 31:2.
   * - 0x06C
     - FQ_MSI_ADDR_HI
     - RW
     - 0
     - [15:0] fault MSI address bits 47:32.
   * - 0x070
     - FQ_MSI_DATA
     - RW
     - 0
     - [31:0] fault MSI data.
   * - 0x090
     - PQ_BASE_LO
     - RW
     - 0
     - [31:12] page-request queue base bits 31:12.
   * - 0x094
     - PQ_BASE_HI
     - RW
     - 0
     - [15:0] page-request queue base bits 47:32.
   * - 0x098
     - PQ_SIZE
     - RW
     - 0
     - [3:0] log2 of the number of ring entries, 0 to 12. A write of 13
       to 15 leaves the field unchanged.
   * - 0x09C
     - PQ_HEAD
     - RW
     - 0
     - [11:0] consumer index, written by software.
   * - 0x0A0
     - PQ_TAIL
     - RO
     - 0
     - [11:0] producer index.
   * - 0x0A4
     - PQ_CTRL
     - RW
     - 0
     - [0] EN, page-request queue enable. [1] MSI, page-request queue
       interrupts are sent as MSI writes.
   * - 0x0A8
     - PQ_STATUS
     - RO, W1C
     - 0
     - [0] OVF (W1C), a request found the ring full. [1] WERR (W1C), a
       record or page-request MSI write had an error response. While it
       is set the ring is stopped. [2] BUSY (RO), a record is queued or
       being written.
   * - 0x0AC
     - PQ_MSI_ADDR_LO
     - RW
     - 0
     - [31:2] page-request MSI address bits 31:2.
   * - 0x0B0
     - PQ_MSI_ADDR_HI
     - RW
     - 0
     - [15:0] page-request MSI address bits 47:32.
   * - 0x0B4
     - PQ_MSI_DATA
     - RW
     - 0
     - [31:0] page-request MSI data.
   * - 0x080
     - PWR_CTRL
     - RW
     - 0x00001000
     - [0] QMODE, quiesce mode (0 retain, 1 invalidate). [15:8]
       IDLE_HYST, idle hysteresis in cycles.
   * - 0x084
     - PWR_STATUS
     - RO
     - 0
     - [0] QUIESCED, the Q-channel is in the stopped state.
   * - 0x088
     - RESUME
     - WO
     - 0
     - [0] RETRY, [13:8] STALL_TAG. A write acts at once, whatever the
       state of the command queue. Reads return 0.
   * - 0x100 to 0x140
     - PERF_n
     - RC
     - 0
     - 32-bit event counters (see `Performance counters`_).

Register access rules
~~~~~~~~~~~~~~~~~~~~~

Every APB transfer completes in its first access-phase cycle. The
following transfers complete with ``apb_pslverr`` high and have no
effect:

* any access to an offset that the map does not list,
* a write to a register whose access is RO (ID, CAP, VERSION, CQ_HEAD,
  FQ_TAIL, PQ_TAIL, PWR_STATUS),
* a write with ``apb_pstrb`` other than ``4'b1111``.

A read with ``apb_pslverr`` high returns 0. ``apb_pprot`` is ignored. A
write to CQ_STATUS, FQ_STATUS or PQ_STATUS is legal and acts only on
its W1C bits.

CQ_BASE, CQ_SIZE, FQ_BASE, FQ_SIZE, PQ_BASE and PQ_SIZE can be changed
only while their queue is disabled and idle (EN=0 and, for the command
queue and the page-request queue, BUSY=0). Writes at other times leave
them unchanged and complete without error. Setting CQ_CTRL.EN from 0 to
1 sets CQ_HEAD to 0, and setting FQ_CTRL.EN or PQ_CTRL.EN from 0 to 1
sets FQ_TAIL or PQ_TAIL to 0. Software writes CQ_TAIL, FQ_HEAD and
PQ_HEAD itself. Only the low CQ_SIZE (FQ_SIZE, PQ_SIZE) bits of the
ring indices are used, and software must write values below the ring
size.

A status bit of IRQ_STATUS, CQ_STATUS, FQ_STATUS or PQ_STATUS that its
event sets in the access cycle of a write that clears it stays set.
Changing CTRL.DIR_MODE, DDT_BASE or a directory or context in memory
does not clear any cached state. Software issues INVAL_CTX or INVAL_ALL
and then a SYNC to make the change visible to every later translation.

Performance counters
~~~~~~~~~~~~~~~~~~~~

The counters are 32 bits wide, count up by one per event and wrap from
0xFFFFFFFF to 0. A write of any value to a counter clears it. A counter
that counts several events in one cycle adds each of them. XLATE_Pp and
UTLB_HIT_Pp count a transaction in the cycle after its address
handshake, FAULT_RECORD and PRQ_RECORD count a record in the cycle after
the B handshake of its write, and IDLE_GATED counts each gated cycle in
that cycle itself. The cycle in which a counter write or read acts is
given in `Ordering and concurrency`_.

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - Offset
     - Name
     - Event
   * - 0x100 + 4p
     - XLATE_Pp
     - Port p (0 to 3) accepted an upstream AR or AW (one per
       transaction, faulted ones included). An AR and an AW accepted
       in the same cycle count two, under any traffic.
   * - 0x110 + 4p
     - UTLB_HIT_Pp
     - An upstream AR or AW of port p was translated from the same-page
       filter or the micro-TLB at its handshake.
   * - 0x120
     - TLB_LOOKUP
     - A request that needs translation (demand, prefetch or PIN)
       entered the main-TLB stage. A second probe is not counted again.
   * - 0x124
     - TLB_HIT
     - A counted lookup was answered from the main TLB or the superpage
       array.
   * - 0x128
     - TLB_SRAM_READ
     - One read access of the set-associative array, for a probe, a
       second probe or an invalidation probe or scan step.
   * - 0x12C
     - WALK_START
     - A walk slot was allocated. A request attached to an active walk
       is not counted.
   * - 0x130
     - WALK_READ
     - A page-table read was issued on the walker port by a walk slot.
       Directory, command and AtomicCompare transactions are not counted.
       The read is counted in the first cycle in which its ARVALID is
       high, not at its handshake.
   * - 0x134
     - FAULT_RECORD
     - A fault record write was acknowledged and FQ_TAIL moved.
   * - 0x138
     - IDLE_GATED
     - A cycle in which every unit clock enable was off.
   * - 0x13C
     - PRQ_RECORD
     - A page-request record write was acknowledged and PQ_TAIL moved.
   * - 0x140
     - PRQ_AUTO
     - An automatic page response was placed in a response buffer.

Walk efficiency is WALK_READ divided by (TLB_LOOKUP minus TLB_HIT).

Port behaviour
--------------

Translation at the handshake
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each port translates every AR and AW in the cycle of its handshake.
The same-page filter of the channel holds the last translation used on
that channel and is used when the transaction has the same device ID,
process ID and 4 KiB page. Otherwise the micro-TLB of the port is
searched. A hit whose permissions do not allow the access, including
a write to a page whose translation is not marked dirty, counts as a
miss. A miss takes a miss-buffer entry and sends a translation request
to the central pipeline, unless a request for the same device ID,
process ID and 4 KiB page is already pending in the miss buffer. In that
case the transaction waits on the pending entry and uses its answer.
A miss-buffer entry has at most one request in the central pipeline at a
time, from the cycle it is sent until the port accepts its answer.

A waiting transaction sends its own request when the shared answer is
a dropped prefetch, a fault, or a translation whose permissions do not
allow its access.

Latency
~~~~~~~

The added latency of a transaction is the number of cycles from its
upstream address handshake (cycle 0) to the first cycle in which the
downstream AxVALID of that transaction is high, for a transaction that
is at the head of its order when it arrives and meets a ready
downstream port. Transactions that do not issue at their handshake
are kept in the port's table, and each channel issues them through an
issue stage that holds the entry chosen from the table in the cycle
before.

A hit is free to issue when no earlier transaction holds it back. For
a read this means that no earlier read with its ARID is held in the
table (waiting for its translation or its turn, or sending its local
error response) or in the AR issue stage. For a write it means that every earlier
write has been issued downstream or terminated, and that the AW issue
stage is empty. A hit that is free to issue takes the downstream
address register in its handshake cycle, whatever the AR issue stage
holds.

An entry in a channel's issue stage does not take the downstream
address register in a cycle with an address handshake on that channel,
whether the new transaction hits or misses. When a handshake has kept
it from a register that had room, the channel holds its AxREADY low
from the next cycle until the entry has taken the register. An entry
therefore waits for a handshake at most once, and takes the register
in the cycle after that handshake, or later only while the downstream
address register is full. A handshake in a cycle in which the register
has no room does not hold AxREADY low. The answer of a main-TLB hit
that arrives in a cycle with a handshake on its channel enters the
issue stage instead of taking the register. An answer that is free to
issue and cannot take the register in its arrival cycle, although the
register has room, because the channel chose or holds another entry
or because of a handshake, holds AxREADY low from the next cycle until
it has taken the register, and is the next entry chosen from the
table. It therefore takes at most 2 cycles more than alone, or more
only while the downstream address register is full. An answer that
arrives while the register is full, and a transaction that uses the
answer of another transaction's miss, wait as table entries and are
not held. Under a hit in every cycle while table entries are
ready, a channel takes an address in every second cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Added latency on AR and AW
   * - Same-page filter or micro-TLB hit that is free to issue
     - Exactly 1 cycle, also when the channel chose a table entry in
       the cycle before or holds one in its issue stage (AR only,
       because on AW the staged write is earlier in AW order).
   * - Main-TLB hit
     - At most 10 cycles (see `Targets`_ for the measured figures).
       Four ports that miss in one cycle with hits that need a second
       probe miss this target and take up to 13 cycles (``make test``,
       suite ``top_ports_second_probe``). An answer that
       arrives in the cycle its channel chooses another ready entry, or
       in a cycle with an address handshake on its channel, takes at
       most 2 cycles more than alone.
       A miss whose request meets a queued prefetch in the miss
       buffer's request register is sent one cycle later.

Write data is forwarded through one register stage. Upstream W beats
are accepted in AW order, and the beats of a write only once its AW has
been issued downstream or the write has been terminated, so a W beat is
never sent downstream before the AW of its write.

Ordering
~~~~~~~~

Reads are ordered by ID. A read is issued downstream only when every
earlier read of its port with the same ARID has been issued downstream
or has had its local error response sent. Reads with different IDs pass
each other freely, so a hit proceeds under any number of misses.

Writes are issued downstream in the order of their upstream AW
handshakes, whatever their IDs, because W data follows AW order and the
port holds no write data. Write translations are requested in parallel,
so several write misses walk at the same time.

A transaction is bound to its translation when it is chosen to issue
downstream, which needs it to be at the head of its ID order, and for a
write at the head of AW order. A hit that is free to issue is bound in
its handshake cycle. A table entry is bound as it enters the issue
stage, or as a main-TLB answer takes the register without the stage,
and stays counted in that epoch while it waits in the stage, also when
a flip marker arrives before it takes the downstream address register.
A table entry that holds a translation and has not been chosen is not
bound. The R beats and B responses of downstream
transactions are returned upstream unchanged. Read data of different
IDs may interleave upstream as it does downstream.

Outstanding limits
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Limit, per port
     - Value
   * - Places: transactions accepted and not yet done (reads and writes
       together)
     - 32
   * - Miss-buffer entries: translation requests queued or sent,
       prefetches included, and stalled transactions (AR and AW
       together)
     - 16

A transaction takes one of the 32 places at its handshake and gives it
back as follows:

* a transaction issued downstream, at its last R handshake or its B
  handshake on the downstream port,
* a terminated read, when the last beat of its local burst is sent
  upstream,
* a terminated write, when its local B response enters the port's
  two-entry B buffer.

A downstream R beat or B response, or a local B response, that waits
in the port's two-entry R or B buffer therefore holds no place. A
transaction that waits in the table or in an issue stage already has
its place when it is issued.

The miss buffer does not limit acceptance. A port holds AWREADY and
ARREADY low while every place is taken, while a quiesce request drains
or is granted (see `Power and Q-channel`_), and as `Latency`_ states.
With one place free, AR and AW are offered it in alternate cycles. A
transaction that misses while every miss-buffer entry is taken waits in
the port's table until one is free. A transaction that waits for its
turn in ID or AW order, for its local error response or on the entry of
another transaction takes no entry, and neither does a hit that can
issue at once. A prefetch is sent only when at least two miss-buffer
entries are free, so that one stays for a demand miss.

Local error responses
~~~~~~~~~~~~~~~~~~~~~

A transaction is terminated when the directory mode or its fault
outcome terminates it (see `Modes`_ and `Fault outcomes`_), or when it
is stalled and a RESUME with RETRY=0 names it. A terminated transaction
gets a local SLVERR response and is never issued downstream.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Channel
     - Local response
   * - Read
     - ARLEN+1 beats on R with RID = ARID, RRESP = SLVERR, RDATA = 0,
       and RLAST on the last beat. The burst is sent only after every
       earlier read of the port with the same ID has sent its last beat,
       and only between downstream bursts on R, never inside one. Later
       reads with that ID wait until its last beat has been sent.
   * - Write
     - Every W beat of the write, up to and including WLAST, is accepted
       and dropped. The B response (BID = AWID, BRESP = SLVERR) is sent
       after the last W beat and after every earlier write of the port
       with the same ID has had its B response.

A terminated write keeps its place in AW order for its W beats. Later
writes are issued downstream in AW order as before.

RUSER[0] (``ruser``) is 1 on every beat of a local read error burst,
and BUSER[0] (``buser``) is 1 on the B response of a local write error,
when the transaction was terminated by a page fault that goes to the
device as a page request (see `Page requests`_). Every other R beat and
B response, downstream ones included, has RUSER and BUSER 0.

Address checks
~~~~~~~~~~~~~~

The upstream address is 64 bits. Its upper bits are checked against the
first translation stage that the context uses, and a failed check is a
page fault of that stage (see `Address range checks`_). Bits
11:0 of the address, and every address bit below the page size of the
translation, pass downstream unchanged.

An upstream burst must not cross a 4 KiB boundary, so the translation
of its start address covers every beat.

Use of AxPROT and pass-through fields
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

AxPROT[0] selects a privileged access (1) or an unprivileged one (0).
AxPROT[2] marks a read as an instruction fetch, which needs execute
permission. AxPROT[2] is ignored for the permission check of a write,
and the EXEC bit of a write's fault record is 0. AxPROT[1] is not used.

Only AxADDR changes from upstream to downstream. AxID, AxLEN, AxSIZE,
AxBURST, AxLOCK, AxCACHE, AxPROT, AxQOS, AxREGION and AxUSER pass
unchanged, as do WDATA, WSTRB, WLAST, RDATA, RRESP, RLAST, RID, BRESP and
BID of downstream transactions.

Next-page prefetch
~~~~~~~~~~~~~~~~~~

When the same-page filter of a channel moves to a new page, the port
sends a prefetch for the page CTRL.PF_DIST pages above it (VA + 4096 x
PF_DIST), with the device ID, process ID, AxPROT and access type (read
for AR, write for AW) of the transaction that entered the page. No
prefetch is sent when PF_DIST is 0. A prefetch takes a
miss-buffer entry and fills the micro-TLB from its answer.

A prefetch never updates a PTE. A prefetch whose walk finds A=0, or
D=0 for a write, is answered like a fault. A prefetch that faults is
dropped without a fault record and does not stall.

Walker-port transactions
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Source
     - ID
     - Transactions
   * - Walk slot s (0 to 7)
     - s
     - PTE reads (ARADDR = PTE address, ARLEN 0) and AtomicCompare A/D
       updates. A slot has at most one transaction outstanding.
   * - Directory walker
     - 8
     - Level-1 entry (ARLEN 0), device context (64 bytes, ARLEN 7) and
       process-table entry (16 bytes, ARLEN 1) reads.
   * - Command queue
     - 9
     - Command reads of one to four consecutive 16-byte commands
       (ARLEN 1, 3, 5 or 7), never past CQ_TAIL or the end of the ring,
       and SYNC MSI writes.
   * - Fault queue
     - 10
     - Record writes, 32 bytes (AWLEN 3, every WSTRB ``8'hFF``), and
       fault MSI writes.
   * - Page-request queue
     - 11
     - Record writes, 32 bytes (AWLEN 3, every WSTRB ``8'hFF``), and
       page-request MSI writes.

An MSI write has AWSIZE ``3'b010`` and AWLEN 0, carries the 32-bit data
on both halves of WDATA, and has WSTRB ``8'h0F`` when address bit 2 is 0
and ``8'hF0`` when it is 1. Every read is ARSIZE ``3'b011`` and INCR.
Several transactions can be outstanding on IDs 8 to 11, and their
responses return in order as AXI4 requires for one ID. The walker port
does not issue a burst that crosses a 4 KiB boundary. SLVERR and DECERR
are error responses on R (any beat) and B. RREADY and BREADY do not wait
for another walker-port transfer.

An accessed/dirty update of an 8-byte PTE at address A is one AXI5
AtomicCompare. Its outbound data is 16 bytes, the compare value and
the swap value, and its inbound data is 8 bytes, half the outbound size.
AWADDR holds the address of the compare value, aligned to half the
outbound size, and the burst is INCR when AWADDR is aligned to the whole
16 bytes and WRAP otherwise.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Signal
     - Value
   * - AWID
     - Walk slot number.
   * - AWADDR
     - A (the PTE address, 8-byte aligned).
   * - AWSIZE
     - ``3'b011`` (8 bytes per beat).
   * - AWLEN
     - 1 (two beats, 16 bytes).
   * - AWBURST
     - INCR (``2'b01``) when A[3] = 0, WRAP (``2'b10``) when A[3] = 1.
   * - AWATOP
     - ``6'b110001`` (AtomicCompare).
   * - W beat 0
     - WDATA = compare value (the PTE as the walker read it),
       WSTRB = ``8'hFF``, WLAST = 0. This beat is at address A.
   * - W beat 1
     - WDATA = swap value (the read PTE with A set, and D set for a
       write), WSTRB = ``8'hFF``, WLAST = 1. This beat is at A + 8 when
       A[3] = 0 and at A - 8 when A[3] = 1.
   * - R
     - One beat with RID = AWID, RDATA = the original value of the PTE
       at A, RLAST = 1.
   * - B
     - One response with BID = AWID.

The memory compares the 8 bytes at A with the compare value and writes
the swap value to A only if they are equal. The update succeeds when the
returned original value equals the compare value. When it differs, the
PTE was changed by someone else and was not written. The walker then
reads the PTE at A again and continues the walk from that level. An
error response on R or B is an ACCESS_FAULT. The walker completes the
update only after it has both the R beat and the B response.

Translation
-----------

Modes
~~~~~

The directory mode applies to every device. In TWO_LEVEL mode the
device context selects the translation of each transaction.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Mode
     - Result
   * - Directory OFF
     - Every transaction is terminated. No record is written.
   * - Directory BARE
     - PA = address[47:0]. A transaction with address bits 63:48 not
       zero is terminated without a record.
   * - FAULT_ALL
     - Every transaction faults with cause FAULT_ALL.
   * - BYPASS
     - PA = address[47:0]. Address bits 63:48 not zero give
       ACCESS_FAULT.
   * - S1
     - The address is a virtual address, translated to a PA by Sv39 or
       Sv48 from a system physical root.
   * - S2
     - The address is a guest physical address, translated to a PA by
       Sv39x4 or Sv48x4.
   * - NESTED
     - The address is translated to a GPA by stage 1, and the GPA to a
       PA by stage 2. The stage-1 root and every stage-1 table address
       are GPAs, each translated by stage 2 before it is read.

The context supplies the VMID and the address-space ID (ASID). With
PIDE=1 the ASID and the stage-1 root come from the process-table entry,
otherwise from the device context. Contexts that share a VMID and an
ASID share their stage-1 TLB entries, so software must give them the
same stage-1 tables.

Address range checks
~~~~~~~~~~~~~~~~~~~~

The first stage that a context uses checks the upstream address. A
failed check is a page fault of that stage. For a guest-page fault the
record's GPA field is the address.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Format
     - Rule
     - Cause when broken
   * - Sv39
     - Bits 63:39 equal bit 38.
     - S1_PAGE_FAULT
   * - Sv48
     - Bits 63:48 equal bit 47.
     - S1_PAGE_FAULT
   * - Sv39x4
     - GPA bits 63:41 zero.
     - GUEST_PAGE_FAULT
   * - Sv48x4
     - GPA bits 63:50 zero.
     - GUEST_PAGE_FAULT

In NESTED mode the same stage-2 rule applies to every GPA that stage 1
produces, whether a table address or the final GPA.

Page walks
~~~~~~~~~~

Stage 1 walks Sv39 (three levels) or Sv48 (four levels) from
S1_ROOT_PPN. Stage 2 walks Sv39x4 or Sv48x4 from S2_ROOT_PPN, whose root
table is 16 KiB and is indexed by GPA[40:30] (Sv39x4) or GPA[49:39]
(Sv48x4). PTEs are 8 bytes. An uncached Sv48x4 nested walk reads 24
PTEs: four stage-2 reads for each of the five GPAs (four stage-1 table
addresses and the final GPA) and four stage-1 reads.

A walk may start below the root when the walk cache holds the non-leaf
entry it needs. In NESTED mode the walk cache's table-page array can
also translate a stage-1 table page without reads. It holds table pages
whose stage-2 leaf had A=1 when it was read, and notes whether that leaf
had W=1 and D=1. The number of reads per walk is therefore not fixed.
A walk reads only tables reachable from the context that its request
read.
Every walk of a request that entered the context stage before an
invalidation ends before the SYNC that follows the invalidation
completes, so software may reuse table memory once that SYNC has
completed.

Page sizes
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Format
     - Leaf sizes
   * - Sv39, Sv39x4
     - 4 KiB, 2 MiB, 1 GiB
   * - Sv48, Sv48x4
     - 4 KiB, 2 MiB, 1 GiB, 512 GiB

A leaf above level 0 whose PPN has nonzero bits below its page size is
a misaligned superpage and a page fault of its stage. A nested
translation has the smaller of the two page sizes and records the
stage-1 page size, which invalidation by address uses. The main TLB
keeps 4 KiB and 2 MiB entries in its set-associative array and 1 GiB
and 512 GiB entries in its superpage array.

Permissions
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Access
     - Required at each stage
   * - Read (AxPROT[2]=0)
     - R=1. A read of an execute-only page faults.
   * - Instruction fetch (read with AxPROT[2]=1)
     - X=1.
   * - Write
     - W=1 (which requires R=1).

At stage 1, an unprivileged access (AxPROT[0]=0) needs U=1. A
privileged access needs U=0, or U=1 with SUM=1 in the context for a read
or a write. SUM does not allow a privileged instruction fetch from a
U=1 page.

At stage 2, every leaf must have U=1 and is checked as an unprivileged
access. The reads of stage-1 tables in NESTED mode are reads at stage
2, and the A/D update of a stage-1 PTE is a write at stage 2. A nested
translation allows an access only when both stages allow it, and it is
dirty only when both leaves have D=1.

Accessed and dirty bits
~~~~~~~~~~~~~~~~~~~~~~~

Every leaf used by an access must have A=1, and for a write also D=1.
This holds at both stages, and for the stage-2 leaves that translate
stage-1 table addresses. With ADE=0 a missing bit is a page fault of its
stage. With ADE=1 the walker sets a missing bit by an AtomicCompare. D
is set only for a write that the walk completes, and never for a read.

In a nested walk with ADE=1, the stage-2 leaf of a stage-1 table page
gets its A bit as soon as that leaf has passed its checks, before the
stage-1 table entry is read, because that read is the access the A bit
records. This AtomicCompare sets A only. The other updates wait until
every check of the walk has passed and are then made in this order:

1. The stage-2 leaf of the stage-1 leaf's table page, in NESTED mode
   when the stage-1 leaf needs an update and this stage-2 leaf lacks D
   (or A). The update of the stage-1 leaf is a write at stage 2, so the
   AtomicCompare sets D, and A if it is still clear.
2. The stage-1 leaf, A and for a write D.
3. The stage-2 leaf of the final GPA, A and for a write D.

The walker keeps the address and value of the stage-2 leaf of the last
stage-1 table page that it translated by reading, and update 1 uses
them. When the table page of the stage-1 leaf was translated by the
table-page array instead, the array entry tells whether its stage-2 leaf
had W=1 and D=1, in which case update 1 is not needed. Otherwise, if the
stage-1 leaf needs an update, the walker translates that table page at
stage 2 again and keeps the leaf it reads. This translation looks up the
table-page array first, and when the array now shows W=1 and D=1 it
ends there without reads and update 1 is not made. Else it reads the
leaf, starting below the deepest stage-2 non-leaf entry that the walk
cache holds. The table-page array saved the reads of one table-page
translation, and this translation takes their place, so the walk stays
within its bound.

Update 1 sets D only on a leaf read in the same walk that maps the
stage-1 leaf's own table page, and only when update 2 is to write that
page. Update 2 follows at once, so D is set for a write that the walk
makes, apart from the restart case below.

The stage-2 leaf of the stage-1 leaf's table page must allow a write
(W=1 and U=1) when the stage-1 leaf needs an update. This check follows
the checks of the stage-1 leaf and comes before the final GPA is
translated. It uses the kept leaf, or the leaf of the repeated
translation, and a failure is a GUEST_PAGE_FAULT with S1_TABLE=1 and the
table page in the record.

A walk that faults after setting A on the stage-2 leaf of a table page
leaves that A set, and makes none of updates 1 to 3. A walk makes one
AtomicCompare for each stage-2 leaf of a table page that it reads with
A=0, at most four, and then at most three for updates 1 to 3. An
AtomicCompare is not a read.

A walk issues at most 24 reads from its start to its end. A failed
AtomicCompare writes nothing, and the walk restarts from the PTE that
changed. The count of 24 then starts again at that re-read, because
software has changed the table. The walk re-reads the PTE and continues
from it as from a first read:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Failed update
     - Restart
   * - A of a table page's stage-2 leaf, or update 1
     - That stage-2 leaf is read again, then the stage-1 entry it
       translates, and the walk goes on from there.
   * - Update 2
     - The stage-1 leaf is read again, then the final GPA is translated.
   * - Update 3
     - The stage-2 leaf of the final GPA is read again.

A stage-2 translation may start below a stage-2 non-leaf entry that the
same walk has already read on the way to its GPA, before or after a
restart, so it can take fewer reads than an uncached translation.
Updates that succeeded before the failure stay. Note that when update 2
fails and the re-read stage-1 leaf no longer needs an update, the D set
by update 1 stays although the walk writes nothing to that table page.
The block does not bound the number of restarts, because software can
change the PTE again before each compare.

A nested Sv48x4 write walk whose walk-cache lookups all miss and whose
PTEs all have A=0 and D=0 reads 24 PTEs and makes seven AtomicCompares.
For each of the four stage-1 tables it reads four stage-2 PTEs, sets A
on the last of them and reads the stage-1 entry. It then reads four
stage-2 PTEs for the final GPA, and sets D on the stage-2 leaf of the
level-0 table page, A and D on the stage-1 leaf and A and D on the
stage-2 leaf of the final GPA.

Fault precedence
~~~~~~~~~~~~~~~~

A walk reports the first fault it meets, in walk order. Within one PTE
the checks are made in this order:

1. V=0, a set reserved bit, W=1 with R=0, or A, D or U set on a
   non-leaf entry.
2. PPN out of range (stage 2, or stage 1 in S1 mode) or a misaligned
   superpage.
3. Permission (R, W, X and U).
4. A=0, or D=0 on a write, with ADE=0.

An error response on a read of the walk, or on an A/D update, ends the
walk with ACCESS_FAULT. A fault found while translating a stage-1 table
address at stage 2 is a GUEST_PAGE_FAULT with S1_TABLE=1 and the table
entry's GPA page in the record.

Tags, ASIDs and global entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

TLB entries are tagged by kind (stage 1 only, stage 2 only, nested),
VMID, ASID and page. In S1 mode the VMID separates devices in the way a
domain ID would. Stage-2-only entries ignore the ASID. A stage-1 or
nested entry whose stage-1 leaf is global (G=1 on the leaf or on any
non-leaf above it) matches every ASID of its VMID. Two guests that use
the same process ID or ASID under different VMIDs never share an entry.

TLB model
~~~~~~~~~

The TLBs follow the model in the ARMv7 virtual memory overview, section
TLB:

* entries are tagged by address-space ID, and global entries are shared
  by every address space of their VMID,
* pages of different sizes share one array,
* pinned entries are never chosen for eviction,
* a change to a page table reaches the block only through explicit
  maintenance, that is an invalidation command followed by a SYNC.

For verification this means the following. Every cache in the block
(same-page filters, micro-TLBs, the main TLB, the walk cache and the
context cache) may hold any translation or table entry that was read
from memory. A transaction may be translated from such an entry or from
a fresh walk, unless a SYNC has completed after an invalidation that
covers the entry. Between an invalidation and the completion of the
SYNC that follows it, both the old and the new translation are legal.
Entries other than pinned main-TLB entries may be evicted at any time.
Faults are never cached, and a transaction that faulted walks again
when it is retried.

The set-associative array has 512 sets of four ways. A 4 KiB entry is
placed in set VPN[8:0] and a 2 MiB entry in set VPN[17:9], where VPN is
bits 63:12 of the upstream address (the VA page of a PIN). 1 GiB and
512 GiB entries go to the superpage array.

A walk result waits in the main TLB's fill queue of eight until it is
written. A result that arrives while the queue holds eight and none is
written in that cycle is dropped. A drop only costs a walk, because the
next miss of the page walks again, so the reference model does not model
it. The queue only fills up while the walker delivers results in most
cycles and a scan takes its cycles. The fill of a PIN's walk is never
dropped for a full queue (see `PIN`_).

A lookup of any TLB (micro-TLB, same-page filter, main TLB or
superpage array) that matches several entries of one page takes one
that allows the access, the lowest such way in the main TLB. An entry
whose D bit is clear does not allow a write. When a write's lookup
matches only entries that lack D, the fill of its walk overwrites the
matched entry instead of taking a replacement victim, and a pinned
entry stays pinned without taking a second pin. So a page that is read
(or prefetched) before it is written ends with one dirty entry after
the write's walk, and later writes to the page hit it. In the main TLB
and the superpage array the fill overwrites the matched entry only when
it belongs in the same array and set, that is when the walk gives the
page size of the matched entry, and it takes the replacement victim
instead when the matched entry was unpinned at the lookup and has been
pinned since. Invalidation is unchanged: every matching entry is
removed.

Commands and SYNC
-----------------

Command queue operation
~~~~~~~~~~~~~~~~~~~~~~~

The command queue is a ring of 2^CQ_SIZE commands at CQ_BASE. Command
*k* is at CQ_BASE + 16 *k*. Software writes commands at CQ_TAIL and then
advances CQ_TAIL. The queue holds at most 2^CQ_SIZE - 1 commands, and
it is empty when CQ_HEAD equals CQ_TAIL. While CQ_CTRL.EN is 1,
CQ_STATUS.ERR is 0 and no quiesce is requested or granted, the block
reads the commands from CQ_HEAD onwards and executes them one at a time
in ring order. CQ_HEAD moves past a command when it retires. The queue
reads only entries from CQ_HEAD up to CQ_TAIL and may read an entry
more than once, so software must not change an entry between the two.

CQ_STATUS.BUSY is 1 while a fetched command has not retired, or while
EN=1, ERR=0 and CQ_HEAD differs from CQ_TAIL. Clearing EN stops the
queue after the command in execution has retired (a SYNC in progress
completes first).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Command
     - Retires when
   * - INVAL_CTX
     - The operation has passed the context stage.
   * - INVAL_VA, INVAL_GPA, INVAL_ASID, INVAL_VMID, INVAL_ALL
     - The operation has been accepted by the main-TLB stage. A TLB
       invalidation is accepted only after the previous one has
       finished its scan.
   * - PIN
     - The lookup has pinned its entry or met the limit, the fill of its
       walk has been written (pinned or at the limit), or the translation
       faulted, and CQ_STATUS.PIN_STATUS has been written.
   * - RESUME
     - The named port has taken the resume.
   * - PRGR
     - The response has been placed in the port's buffer or refused.
   * - SYNC
     - Step 5 below is complete.

The scope of each invalidation is given in `Invalidation rules`_.

PIN
~~~

PIN translates the VA page for device DID as an unprivileged data read
(WRITE=0) or write (WRITE=1), with process ID PID when PID_VALID=1 and
process ID 0 otherwise. The translation follows every rule of a
demand access, A/D updates included, and the resulting main-TLB or
superpage entry is pinned. A pinned entry is removed only by an
invalidation that covers it (INVAL_ALL included) or by a quiesce in
invalidate mode.

The command queue sends a PIN into the pipeline only when no TLB
invalidation is active in the main TLB, scan included, so that the
scan of an earlier invalidation cannot remove the entry after it has
been pinned. A PIN whose lookup hits in the main TLB pins the entry it
hit and completes. A PIN that misses goes to the walker like a demand
miss, and may share a walk with demand requests of the same page and
walk key (see `Ordering and concurrency`_). When the PIN's own permission checks pass on the walk's
result, the fill of that walk is written pinned, the pin limits are
checked as it is written, and the PIN completes when the fill has been
written. That fill is never dropped for a full fill queue, so no other
fill can evict the page between its walk and its pin. A PIN whose
checks fail ends with FAULT and pins nothing.

A PIN is sent again when its walk's answer is stale, or when its fill
is dropped because an invalidation or a quiesce flush passed the main
TLB before the fill was written. Both need such an operation to pass
the main TLB after the PIN entered the pipeline, which cannot happen
while the PIN executes, because commands execute one at a time and a
quiesce waits for the command in execution. A PIN therefore ends with
OK or LIMIT on a mapped page, and with FAULT only for a translation
fault.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - PIN_STATUS
     - Condition
   * - 0 OK
     - The entry is pinned, or was already pinned. Also for a BYPASS
       context or BARE directory mode, where nothing is pinned.
   * - 1 LIMIT
     - The set of the entry (see `TLB model`_) already holds two pinned
       ways, or eight superpage entries are already pinned, when the
       entry would add a pin at the lookup or at its fill. The entry is
       not pinned, though it may be filled as an ordinary entry. A fill that overwrites a pinned entry of
       its own page adds no pin (see `TLB model`_).
   * - 2 FAULT
     - The translation faulted, including directory OFF, FAULT_ALL and
       every context fault. No fault record is written.

RESUME
~~~~~~

RESUME names a stalled transaction by its stall tag, the port in bits
5:4 and the miss-buffer slot in bits 3:0. With RETRY=1 the translation
is requested again and may fault again, with a new record. With RETRY=0
the transaction is terminated with a local error response. A RESUME
whose tag names no stalled transaction has no effect. A RESUME acts on
whatever transaction is stalled in the slot when it executes, so
software must resume each stall record once.

A write to the RESUME register has the same effect as a RESUME command
with the same RETRY and STALL_TAG. It acts at once, whatever the state
of the command queue (disabled, halted on an error, or waiting on a
SYNC), and it is the way out when a SYNC waits on a stalled transaction
whose RESUME is not among the next eight commands.

SYNC
~~~~

A SYNC completes once every invalidation that retired before it has
taken full effect. It proceeds through these steps in order, and only
one SYNC is in progress at a time.

1. Every earlier invalidation has finished, scans included.
2. No stale request remains in the central path, page requests
   included (see `Order with invalidations and SYNC`_).
3. An epoch flip marker is sent to every port through the response
   stream.
4. Every port reports that the outstanding count of its previous epoch
   is zero.
5. If MSI=1, MSI_DATA has been written to the MSI address and the write
   has been acknowledged. Then, if IRQ=1, IRQ_STATUS.SYNC is set. CQ_HEAD
   then moves past the SYNC.

When CQ_HEAD moves past a SYNC, the following holds for every
invalidation that retired before it. No micro-TLB entry, same-page
filter content, main-TLB entry, walk-cache entry or context-cache entry
that it covers remains. Every walk of a request that entered the
context stage before it has retired or been discarded. Every downstream
transaction that was translated with a covered entry has received its
response. No later transaction uses a covered entry.

A SYNC with MSI=0 and IRQ=0 completes silently, and software sees its
completion in CQ_HEAD.

RESUME look-ahead
~~~~~~~~~~~~~~~~~

A bound write can depend on a stalled read through its master, so a SYNC
in step 4 can wait for a RESUME. While a SYNC is at the head and has not
completed, the queue reads the eight commands that follow it (those that
are before CQ_TAIL, including ones written while the SYNC waits) and
executes every RESUME among them at once, in ring order. PRGRs among
them run early by the rule of `PRGR`_, and other commands among them
wait. CQ_HEAD still moves in ring order, and a RESUME that
was executed early retires without acting again when the head reaches
it, also after an error halt and restart. An illegal command or a read
error in the look-ahead window is acted on only when the head reaches
it. In a ring of fewer than 16 entries the window does not reach past
the ring's end.

Command errors
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - ERR_CODE
     - Name
     - Condition
   * - 1
     - ILLEGAL
     - An unknown opcode, or a set reserved bit.
   * - 2
     - FETCH
     - An error response on a command read.
   * - 3
     - MSI
     - An error response on the MSI write of a SYNC.

On an error the queue sets CQ_STATUS.ERR, ERR_CODE and IRQ_STATUS.CQ_ERR
and halts with CQ_HEAD at the failing command, which does not retire.
Writing 1 to CQ_STATUS.ERR clears ERR and ERR_CODE and restarts the
queue at CQ_HEAD, which reads the command again. Software corrects an
illegal command before it clears ERR. A SYNC that failed on its MSI
write is executed again from step 1, and IRQ_STATUS.SYNC is not set
for the failed attempt.

Fault queue
-----------

Records and slots
~~~~~~~~~~~~~~~~~

The fault queue is a ring of 2^FQ_SIZE records at FQ_BASE. The block
writes a record at FQ_TAIL and then advances FQ_TAIL. Software reads
records from FQ_HEAD and advances FQ_HEAD. The ring holds at most
2^FQ_SIZE - 1 records, so with FQ_SIZE = 0 every fault that needs a
record overflows.

A slot is reserved for every record before the transaction learns its
outcome. The free-slot count is 2^FQ_SIZE - 1 minus the records in the
ring (FQ_TAIL - FQ_HEAD, modulo the ring size) minus the slots reserved
and not yet written. A request for a slot is answered in the cycle it
is made, from that count, so two faults cannot receive the same slot.
Records are written one at a time, in the order their slots were
reserved, each at the current FQ_TAIL. FQ_TAIL advances only after the
write response of the record (BRESP OKAY), and IRQ_STATUS.FAULT is set
in the same cycle.

Fault outcomes
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Condition
     - Outcome
   * - Prefetch fault
     - Prefetch dropped. No record, no overflow.
   * - PIN fault
     - PIN_STATUS FAULT. No record, no overflow.
   * - Stage-1 page fault (0x10) or guest-page fault (0x11), PRE = 1
     - Transaction terminated with the page-request hint. No record,
       no overflow and no stall, whatever STALL, SUPPRESS and FQ_CTRL.EN
       are.
   * - FQ_CTRL.EN = 0
     - Transaction terminated. No record, no overflow.
   * - SUPPRESS = 1 in a valid device context
     - Transaction terminated. No record, no overflow.
   * - Walker fault (0x10 to 0x12), STALL = 1, free slot
     - Slot reserved. The transaction is stalled in its miss-buffer
       entry, and the record has STALLED = 1 and its STALL_TAG.
   * - Walker fault, STALL = 0, free slot
     - Slot reserved, record with STALLED = 0, transaction terminated.
   * - Context-stage fault, free slot
     - Slot reserved, record with STALLED = 0, transaction terminated.
   * - Any fault that needs a record, no free slot
     - Transaction terminated, no record. FQ_STATUS.OVF and
       IRQ_STATUS.FQ_OVF are set.

A terminated transaction does not wait for its record to be written.
FQ_STATUS.OVF is sticky until software clears it, and records are
still written whenever a slot is free while it is set.

Stalled transactions
~~~~~~~~~~~~~~~~~~~~

A stalled transaction keeps its miss-buffer entry until a RESUME names
its tag. Later transactions with its ID wait behind it, and when it is
a write every later write of its port waits too, because writes are
issued in AW order. Transactions that wait behind a stall are not
bound. The port goes on accepting transactions up to its limits, and
reads of other IDs proceed.

Record write errors
~~~~~~~~~~~~~~~~~~~

An error response on a record write sets FQ_STATUS.WERR and
IRQ_STATUS.FQ_WERR. The record is lost, FQ_TAIL does not move and the
slot is freed. When the record belonged to a stalled transaction, that
transaction is terminated as if by a RESUME with RETRY=0, because
software cannot resume it without the record.

Fault interrupt and MSI
~~~~~~~~~~~~~~~~~~~~~~~

With FQ_CTRL.MSI = 0 the fault-queue bits of IRQ_STATUS (FAULT, FQ_OVF,
FQ_WERR) drive ``irq_o`` through IRQ_ENABLE like the other bits. With
FQ_CTRL.MSI = 1 these three bits are still set but do not drive
``irq_o``. Instead, one MSI write of FQ_MSI_DATA to FQ_MSI_ADDR is sent
each time the OR of the enabled fault-queue bits changes from 0 to 1.
Software clears the bits to allow the next MSI. An error response on a
fault MSI sets FQ_STATUS.WERR and IRQ_STATUS.FQ_WERR and sends no
further MSI until software has cleared the enabled fault-queue bits after
the error. The rise that the error itself causes, when software cleared
the bits while the failed MSI was in flight, sends no MSI.

Page requests
-------------

A device whose context has PRE=1 handles its own page faults. A demand
transaction that takes a stage-1 page fault or a guest-page fault ends
at once with a local error response that carries the page-request hint
(RUSER[0] or BUSER[0]), and no fault record is written. The device then
sends a page request on its port's page-request channel. The block
records it in the page-request queue, software makes the page present
and answers with a PRGR command, the block sends the page response on
the port's page-response channel, and the device retries. Nothing waits
inside the block while software works. Access faults, context faults
and prefetch faults are not changed by PRE.

Taking a request
~~~~~~~~~~~~~~~~

Each port's page-request channel has a one-entry buffer, and
``prq_ready`` is 1 while it is empty. The block takes one page request
at a time into the central pipeline, choosing among the full buffers
round robin. A port's request is taken only while its response buffer
(see `Page responses`_) can also hold the automatic answer of the
request, and only once the port's previous request has been recorded
(its record write acknowledged), answered or dropped. The requests of one port are therefore recorded and answered
in the order the port sent them. Requests of different ports may be
recorded in any order.

The context stage resolves the device ID and the process ID exactly as
for a translation, directory walk and process-table entry included. A
request with ``prq_pid_valid`` = 0 uses process ID 0. The context is the
one that the context stage holds when the request passes it.

Outcome
~~~~~~~

A request is recordable when the directory mode is TWO_LEVEL and its
device context is valid, has no fault, is not in FAULT_ALL mode and has
PRE=1. Exactly one of the following happens to every request taken.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Outcome
   * - Not recordable (a context fault, PRE=0, FAULT_ALL, directory
       mode OFF or BARE)
     - LAST=1: automatic answer, code 1 (invalid request). LAST=0:
       dropped.
   * - Recordable, PQ_CTRL.EN = 0 or PQ_STATUS.WERR = 1
     - LAST=1: automatic answer, code 15 (response failure). LAST=0:
       dropped.
   * - Recordable, ring full
     - LAST=1: automatic answer, code 0 (success). LAST=0: dropped.
       PQ_STATUS.OVF and IRQ_STATUS.PQ_OVF are set in both cases.
   * - Recordable, free slot
     - The record is written (see `Page-request records`_).

A request that is recorded gets no automatic answer. Software answers
the group with a PRGR. A device that receives success for a full ring
retries, faults again and asks again.

Page-request queue
~~~~~~~~~~~~~~~~~~

The page-request queue is a ring of 2^PQ_SIZE records at PQ_BASE and
follows the rules of the fault queue. The block writes records at
PQ_TAIL, and software reads them from PQ_HEAD and advances PQ_HEAD. The
ring holds at most 2^PQ_SIZE - 1 records. The free-slot count is
2^PQ_SIZE - 1 minus the records in the ring minus the records queued
and not yet acknowledged. Up to four records can be queued for writing,
and the next request can be taken while they are written. Records are
written in the order they were queued. PQ_TAIL advances after the OKAY
response of a record's write, and IRQ_STATUS.PRQ is set and PRQ_RECORD
counts in the same cycle.

An error response on a record write sets PQ_STATUS.WERR and
IRQ_STATUS.PQ_WERR, and PQ_TAIL does not move. That record and every
other record still queued or in flight become automatic answers with
code 15 for LAST=1 and are dropped for LAST=0. A write already issued
whose response arrives later does not move PQ_TAIL either. An error
response on a page-request MSI also sets PQ_STATUS.WERR (see below),
and the records still queued or in flight become automatic answers in
the same way. The ring stays stopped until software clears WERR.

When software clears PQ_CTRL.EN, every record not yet written becomes an
automatic answer in the same way. A write already issued completes, and
its response, even OKAY, does not move PQ_TAIL and turns into the same
automatic answer, and an error response to it sets PQ_STATUS.WERR as
on an enabled ring. PQ_STATUS.BUSY is 1 while a record is queued or being
written, and software must wait for BUSY=0 before it reuses the ring's
memory.

With PQ_CTRL.MSI = 0 the page-request bits of IRQ_STATUS (PRQ, PQ_OVF,
PQ_WERR) drive ``irq_o`` through IRQ_ENABLE. With PQ_CTRL.MSI = 1 they
are still set but do not drive ``irq_o``, and one MSI write of
PQ_MSI_DATA to PQ_MSI_ADDR is sent each time the OR of the enabled
page-request bits changes from 0 to 1, with the error rules of the
fault-queue MSI (see `Fault interrupt and MSI`_), PQ_STATUS.WERR and
IRQ_STATUS.PQ_WERR taking the place of the fault queue's bits.

Page responses
~~~~~~~~~~~~~~

Each port has a response buffer of two entries, sent on its
page-response channel in the order they were placed. A response carries
the device ID, process ID, process-ID valid bit and group index of its
request or PRGR and the code. Its process ID is 0 when the valid bit
is 0.
While a request of the port is in the central pipeline or its record is
queued, one entry is reserved for its automatic answer, and the
reservation ends when the answer is placed or the record's write is
acknowledged. PRQ_AUTO counts every automatic answer placed.

A PRGR places its response in the buffer of the port it names if an
entry is free and not reserved. Otherwise it completes at once without
a response, and CQ_STATUS.PRGR_FULL and IRQ_STATUS.PRGR_FULL are set,
so that a device that stops taking responses never holds up the command
queue. Software reissues the PRGR or resets the device.

PRGR
~~~~

PRGR sends a page response with the code, device ID, process ID and its
valid bit and group index of the command to the named port. It is
executed in ring order and retires when its response has been placed or
refused. A PRGR among the eight commands that follow a waiting SYNC is
executed early once that SYNC has sent its flip marker to every port
(step 3), if no other SYNC lies between the two. Its response then
reaches the port after every invalidation marker that the SYNC waits
for, so a device sees it only after every micro-TLB has applied those
invalidations. CQ_HEAD still moves in ring order, and an early PRGR
retires without acting again when the head reaches it. A command of the
window that could not be read stops the search for early PRGRs behind
it, because it may be a SYNC, and so does a command with the SYNC
opcode whose reserved bits are set. Any other illegal command does not.

A PRGR that a device may need before a waiting SYNC can complete must
therefore be written among the eight commands that follow that SYNC,
with no other SYNC between them. Unlike RESUME, a page response has no
register path, so a PRGR further away or behind a second SYNC waits for
the first SYNC, which can then wait for ever.

Order with invalidations and SYNC
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A page request carries the stale flag of a request in the central path
(see `Stale requests`_). SYNC step 2 also waits until every page request
that entered the context stage before an invalidation that retired
before the SYNC has had its record acknowledged (PQ_TAIL moved) or its
automatic answer placed, a record turned into an automatic answer
included, or has been dropped. Software disables page requests for a
device by clearing PRE, issuing INVAL_CTX for the device and a SYNC.
After that SYNC no record of a request taken before it can appear. A
local error response with the hint that was decided before the SYNC
can still reach the device after it, because a terminated transaction
is not counted in the epochs. The page request that the device then
sends is not recorded, and with LAST=1 it is answered with code 1.

Invalidation rules
------------------

Scope of each command
~~~~~~~~~~~~~~~~~~~~~

"Covering" below means that the entry's page contains the named
address. A nested entry is matched on its stage-1 page size by INVAL_VA,
so one command reaches every smaller entry that a stage-1 superpage was
split into.

.. list-table::
   :header-rows: 1
   :widths: 14 40 22 24

   * - Command
     - Main TLB, superpage array and micro-TLBs
     - Walk cache
     - Context cache
   * - INVAL_VA
     - Stage-1 and nested entries of VMID covering VA. With
       ASID_VALID=1 only non-global entries of ASID, else every ASID
       and global entries.
     - Every entry of VMID.
     - None.
   * - INVAL_GPA
     - Stage-2 entries of VMID covering the GPA, and every nested entry
       of VMID.
     - Every entry of VMID.
     - None.
   * - INVAL_ASID
     - Every non-global stage-1 and nested entry of VMID and ASID.
     - Every entry of VMID.
     - None.
   * - INVAL_VMID
     - Every entry of VMID.
     - Every entry of VMID.
     - None.
   * - INVAL_CTX
     - Micro-TLB entries of DID (and of PID when PID_VALID=1), bypass
       entries included. The main TLB is not touched.
     - None.
     - Entries of DID (and of PID when PID_VALID=1).
   * - INVAL_ALL
     - Every entry, pinned ones included.
     - Every entry.
     - Every entry.

Every invalidation also clears each same-page filter whose translation
it covers, matched as the micro-TLB entries are.
Pinned entries are removed by any invalidation that covers them. When a
context's tables or ASID change, INVAL_CTX alone is not enough, because
the main TLB keeps the old translations. Software then also invalidates
by ASID or VMID.

Stale requests
~~~~~~~~~~~~~~

Every request in the central path carries a stale flag from the
context stage until the port accepts its response. Every invalidation
sets the flag on every request that entered the context stage before
it, wherever that request is: in a later pipeline stage, in a second
probe, parked in the context miss buffer, in the walker queue, in a
page walk or a directory walk, or in a response waiting for the port.

A stale request is still answered, and its answer may translate the
transaction that asked for it and the transactions waiting on the same
miss-buffer entry. A stale answer never fills the micro-TLB or a
same-page filter, a stale walk fills neither the main TLB nor the walk
cache, and a stale directory walk does not fill the context cache. No
fresh request attaches to the walk of a stale request. A request that
is stale when its second probe hits does not move the size predictor,
and a stale walk sets no sticky size bit, because the context-cache
entry that the request names may since have been cleared and loaded for
another context (as after a directory walk that an invalidation
stopped).

A request parked on a context miss waits for a directory walk of its
device ID and process ID. When that walk completes, the request is
replayed into the context stage with the context or the fault that the
walk read, whether or not the fill was written. It keeps its stale flag,
because the walk may have read the context before an invalidation. A
parked request of the same device ID with another process ID is
replayed as a new lookup, which clears its stale flag because the
request holds no context yet, and it parks again on a miss. A request
that misses while a walk of its key runs waits for a later walk if an
invalidation has passed the context stage since that walk started.

Directory walks start one at a time, in round-robin order over the
parked requests, and the next walk starts only after every request
replayed by the last one has left the miss buffer. After a command, a
waiting replay enters the context stage before the next command. A
walk reads at most three entries (the level-1 entry, the device
context and the process-table entry). A request that misses in the
context cache is therefore answered before the context cache has
issued 3 x (M + 1) directory reads after the miss, where M is the
number of miss-buffer entries (18, so 57 reads), however many commands
and port requests arrive.

Where an invalidation takes effect
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

INVAL_CTX clears the context cache as it passes the context stage, so a
request behind it misses and reads the new context. INVAL_ALL clears
the context cache there too. A TLB invalidation takes effect in the
cycle it passes the main-TLB stage:

1. Lookups from then on treat matching entries as misses until the
   background scan has cleared them. A stage-1 address invalidation
   probes its two sets and the superpage array, and scans as well while
   split nested entries may exist. Stage-2, address-space and VMID
   invalidations scan. INVAL_ALL clears every valid bit at once.
2. Every fill not yet written to the main TLB or the walk cache is
   dropped. A context-cache fill is stopped earlier, as the invalidation
   passes the context stage, because a directory walk marked stale there
   fills nothing.
3. Matching walk-cache entries are cleared.
4. An invalidation marker enters the response stream of every port,
   behind every response that left the pipeline before it. Each port
   clears its matching micro-TLB entries and same-page filters in the
   cycle the marker arrives.

INVAL_CTX goes on through the pipeline behind the requests ahead of it
and sends its marker in the same way.

Epochs
~~~~~~

Each port keeps a one-bit epoch and an outstanding count for each of
the two epoch values. Binding a transaction takes the current epoch
and increments its count. The last R beat or the B response of the
downstream transaction decrements the count of the epoch that the
transaction took. Terminated transactions are not counted.

A flip marker changes the port's epoch from the cycle after it
arrives. A transaction bound in the cycle the marker arrives, a hit at
its handshake included, takes the epoch before the flip. In the cycle
the marker arrives, every
translation held by a transaction that is not yet bound is discarded,
whether it came from the micro-TLB, the same-page filter or a response.
Such a transaction is looked up again when it reaches the head of its
order. The
epoch serves only the outstanding counts, so a held translation can
never survive two SYNCs. Transactions waiting behind a stalled fault are
not bound and do not hold up step 4 of a SYNC.

Power and Q-channel
-------------------

Clock enables
~~~~~~~~~~~~~

Every unit except the register block and the power controller has its
own clock enable: the four translation buffer units, the request
arbiter, the context cache, the main TLB, the walk cache, the walker,
the command queue, the fault queue, the page-request unit and the
memory interface. A unit's
enable is on in a cycle when the unit is busy, when a request, response
or marker arrives at it, or when either was true in one of the
PWR_CTRL.IDLE_HYST cycles before. Because an arriving valid turns the enable on in
its own cycle, no latency in this document contains a wake-up cycle.
Every enable is on in every cycle of reset, including the last one, in
which ``rst_ni`` is already high, so every unit takes the edge that ends
reset. Every enable is also on in the first cycle after the Q-channel
leaves the request or stopped state, which is the first cycle in which
``qdeny_o`` is high on a deny or ``qacceptn_o`` is high again after an
exit. These cycles do not depend on IDLE_HYST and do not start its
count, and they are not counted as gated idle cycles. With
IDLE_HYST = 0 an enable is otherwise on only in active cycles. SRAM chip enables
are asserted only for an access.

Q-channel
~~~~~~~~~

``qreqn_i`` passes through a two-flop synchronizer, so the block sees a
change two cycles after it. The block leaves reset in the run state and
``qreqn_i`` must be high while ``rst_ni`` is low.

.. list-table::
   :header-rows: 1
   :widths: 16 10 12 10 52

   * - State
     - qreqn_i
     - qacceptn_o
     - qdeny_o
     - Block
   * - Run
     - 1
     - 1
     - 0
     - Normal operation.
   * - Request
     - 0
     - 1
     - 0
     - Draining. Moves to stopped (accept) or denied.
   * - Stopped
     - 0
     - 0
     - 0
     - Quiesced, PWR_STATUS.QUIESCED = 1.
   * - Exit
     - 1
     - 0
     - 0
     - ``qacceptn_o`` rises once the block sees ``qreqn_i`` high, and
       the block runs.
   * - Denied
     - 0
     - 1
     - 1
     - Normal operation, waiting for ``qreqn_i`` to rise.
   * - Continue
     - 1
     - 1
     - 1
     - ``qdeny_o`` falls once the block sees ``qreqn_i`` high.

On a request the upstream ports stop accepting AR and AW (AxREADY low)
and the page-request channels stop accepting requests (``prq_ready``
low), while W beats of accepted writes and every response, page
responses included, still flow. The
command queue stops after the command in execution retires, and a SYNC
in progress completes first. A command is in execution when it started
before the request was seen, and it starts once it is at CQ_HEAD and
its read data has arrived. A command whose read data has not arrived
when the request is seen is not in execution. It stays at CQ_HEAD, and
the request is denied at the end of the drain. The block then waits
until every
downstream transaction has had its response, and every walk, directory
walk, prefetch, record write (page-request records included), MSI
write and page request in the central pipeline has finished. After this
drain, in invalidate mode (PWR_CTRL.QMODE = 1), every micro-TLB and
same-page filter, the main TLB and superpage array (pinned entries
included), the walk cache and the context cache are cleared. In retain
mode they are kept. The request is then accepted.

The request is denied, and normal operation resumes at once, when any
of these holds during the drain:

* a transaction is stalled on a fault,
* an upstream ARVALID or AWVALID is high,
* a ``prq_valid`` input is high,
* a page request waits in a port's request buffer, or a page response
  waits in a port's response buffer,
* at the end of the drain, the command queue is enabled and CQ_HEAD
  differs from CQ_TAIL.

While stopped, the upstream ports and the page-request channels accept
nothing and the command queue fetches nothing. The register port stays usable, and the SoC may stop
the clock. In invalidate mode it may also remove power from the
TLB arrays, whose contents are not used again. The block runs again
once ``qacceptn_o`` has risen.

``qactive_o`` is the OR of the ARVALID, AWVALID and ``prq_valid``
inputs of the four upstream ports, ``apb_psel``, a command-waiting flag
and a registered busy flag. The command-waiting flag is 1 while the
command queue is enabled and CQ_HEAD differs from CQ_TAIL, from the
cycle after the access cycle of the CQ_TAIL write. The busy flag is set
when any unit clock enable is on, and is cleared at the edge at which
the block enters the stopped state and at each edge at which it stays
there. With none of the inputs above high and no command waiting,
``qactive_o`` is therefore low when ``qacceptn_o`` falls and stays low
while stopped, in both quiesce modes and with any IDLE_HYST. ``qactive_o``
is combinational from these inputs so that it can wake a block whose
clock is stopped. It is one of the exceptions to the rule that every
output comes from a flop. Another is the physical page (bits 47:12)
of ARADDR and AWADDR on a downstream port in the first cycle of an
address that a micro-TLB hit issued. That page is read from the
micro-TLB by an entry index registered at the upstream handshake, and
is held in a flop from the next cycle on. The others are the outputs
of the register port and three readies. ``apb_pready``,
``apb_pslverr`` and ``apb_prdata`` are decoded from ``apb_psel``,
``apb_penable``, ``apb_paddr``, ``apb_pwrite`` and ``apb_pstrb``, and
``apb_prdata`` also passes the register read multiplexer. The
downstream BREADY and RREADY and the upstream WREADY are gated by
``rst_ni`` (see `Reset`_). All of these exceptions are timed against
the input and output delays of the constraints. The upstream AWREADY
and ARREADY and
every ``prq_ready`` also pass a decode of the Q-channel state register,
which holds them at 0 during a drain and while stopped. Their other
input is a flop, which is 0 in every cycle of reset.

Reset
-----

The block has one clock domain and one reset. It is in reset in every
cycle that follows a rising edge of ``clk_i`` at which ``rst_ni`` is
low, and ``rst_ni`` must be low for at least one rising edge. Reset
ends at the first rising edge at which ``rst_ni`` is high again.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Outputs while in reset
     - Value
   * - Upstream AWREADY, WREADY, ARREADY, BVALID, RVALID,
       ``prq_ready``, ``prs_valid``
     - 0
   * - Downstream and walker-port AWVALID, WVALID, ARVALID, walker-port
       BREADY and RREADY
     - 0
   * - Downstream BREADY and RREADY
     - 0 while ``rst_ni`` is low, 1 in the last cycle of reset
   * - ``apb_pready``, ``apb_pslverr``, ``irq_o``, ``qdeny_o``
     - 0
   * - ``qacceptn_o``
     - 1
   * - ``qactive_o``
     - OR of the upstream ARVALID, AWVALID and ``prq_valid`` inputs and
       ``apb_psel``

Reset returns every register to its reset value and clears every
valid bit (micro-TLBs, same-page filters, main TLB and superpage array
with their pinned bits, walk cache, context cache), the miss buffers,
every walk, the epochs and outstanding counts, stalled transactions,
slot reservations, command-queue state, the page-request and
page-response buffers with their reservations, the page-request queue's
queued records, the performance counters and the Q-channel state. Memory is not touched. The SRAM contents of the
main TLB are not used after reset, because the valid bits are flops.

A reset drops every transaction in flight. Accepted upstream
transactions get no response, and responses to transactions issued
before the reset are not expected. The AXI and APB agents attached to
the block must therefore be reset with it. An AtomicCompare, record
write or MSI write in flight at the reset may or may not have reached
memory.

In the first cycle after reset the upstream AWREADY and ARREADY and
every ``prq_ready`` are high, so an address transfer or a page request
can complete in that cycle, and an APB transfer can start in it. The
same readies are high in the first cycle in which ``qacceptn_o`` is
high again after a quiesce exit, and in the first cycle in which
``qdeny_o`` is high. After
reset CTRL.DIR_MODE is OFF, so such a transaction is terminated with
SLVERR and no record. A page request taken then is resolved with the
directory mode OFF, so it is answered with code 1 when LAST=1.

Ordering and concurrency
------------------------

The table gives the outcome wherever two requests meet on one address
or resource. Where it says that the order is free, the model must
accept every order.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests that meet
     - Outcome
   * - Invalidation and a walk in flight to the same page
     - The walk's requests become stale. The walk completes and answers
       its requests, but fills neither the main TLB nor the walk cache,
       and a later request for the page starts a new walk. A
       transaction may use the old translation only if it is bound
       before the flip marker of the next SYNC, and that SYNC waits for
       its response. This holds for every cycle offset between the
       invalidation and the walk's last read.
   * - Invalidation and a queued fill
     - A fill not yet written when the invalidation passes the main-TLB
       stage is dropped, whatever its page. A fill written before is
       cleared by the probe or scan, and lookups treat it as a miss
       meanwhile.
   * - Invalidation and an active scan
     - A second TLB invalidation waits until the active one has
       finished. Lookups take the SRAM ahead of the scan, and the scan
       gets at least one cycle in four.
   * - Invalidation and a directory walk
     - The parked requests become stale, the walk does not fill the
       context cache, and the parked requests are replayed with the
       context that the walk read when it completes. They keep their
       stale flag, so they are answered but fill nothing, and a SYNC
       waits for them.
   * - Invalidation and a response in flight
     - A response that left the pipeline before the invalidation
       reaches its port before the marker, may fill the micro-TLB, and
       is then cleared by the marker. A response that was in the
       pipeline is stale and fills nothing.
   * - Invalidation and a pinned entry
     - Removed when covered, like any other entry.
   * - Two walks to one page
     - A request attaches to an active walk only when kind, VMID, ASID,
       4 KiB page, access type (read, write, instruction), privilege,
       SUM, the A/D update enable, the table formats and roots, and
       demand or prefetch are equal, and the walk's requests are not
       stale. Every request on a walk gets the walk's outcome. Otherwise a second walk
       starts, and both may fill. A walk holds at most four requests, so
       a fifth request with an equal key starts its own walk or waits in
       the walker queue.
   * - Walk result and a full fill queue
     - The result is dropped when the queue holds eight and none is
       written in that cycle, and the page walks again on its next miss.
       The fill of a walk that a PIN waits on is never dropped.
   * - Fill and lookup of one page
     - A lookup that misses while a fill for its page is queued goes on
       to the walker. Its fill may create a second entry for the page.
   * - Duplicate TLB entries
     - A lookup takes the lowest matching way that allows the access,
       and every invalidation clears every matching way, so a duplicate
       never changes a result. A write's fill overwrites a clean entry
       that its lookup matched (see `TLB model`_).
   * - PIN and a fill of the same set
     - The PIN's fill is written pinned, so a fill of the same set in a
       later cycle takes another way. A PIN that hits pins the way it
       hit in its lookup cycle, unless a forced fill of that cycle may
       take the way. The PIN then walks, which shows as walker reads, and
       its fill is pinned.
   * - PIN and a demand walk of the same page
     - A PIN may attach to a demand walk, and a demand request to the
       PIN's walk. Either way the walk answers every request on it, and
       its fill is written pinned when the PIN's own checks pass.
   * - Demand miss and a prefetch for one page
     - The demand waits on the prefetch's miss-buffer entry. If the
       prefetch is dropped, faults or does not allow the access, the
       demand sends its own request.
   * - A/D update and a software write to the PTE
     - The AtomicCompare fails, nothing is written, and the walker reads
       the PTE again.
   * - RESUME and SYNC
     - A RESUME among the eight commands after a waiting SYNC executes
       at once. A RESUME further on executes only after the SYNC, so the
       RESUME register must be used when the SYNC depends on it. A
       retried translation enters the pipeline after the invalidations
       and is fresh.
   * - RESUME register and a RESUME command for one tag
     - The first to execute acts. The second has no effect, unless the
       slot holds a new stalled transaction, which it then resumes.
   * - Stalled transaction and SYNC
     - A stalled transaction and those waiting behind it are not bound,
       so they do not hold up the SYNC.
   * - Quiesce and upstream traffic
     - No address is accepted after the request is seen. An address
       presented during the drain denies the request. Accepted
       transactions complete normally.
   * - Quiesce and commands
     - The command in execution retires. Commands left in the enabled
       queue at the end of the drain deny the request. A CQ_TAIL write
       while stopped raises ``qactive_o`` and is executed after the
       exit.
   * - Quiesce and SYNC
     - A SYNC in progress completes, MSI write included, before the
       drain can end.
   * - Reset and traffic
     - Everything in flight is dropped (see `Reset`_).
   * - Commands, replays and port requests at the context stage
     - One operation enters the context stage per cycle. Command-queue
       operations go first, then context replays, then port requests.
       A port request that is waiting at the context stage is taken
       after at most four consecutive operations from the command queue
       or from context replays. The waiting port request is the one that
       the arbiter offers to the stage, and it always finds a free entry
       in the context miss buffer, which has one entry per credit. A
       waiting command is taken after at most two other operations (a
       replay and a port request).
   * - Requests of several ports in one cycle
     - The arbiter grants one per cycle among ports holding a credit,
       and the page-request unit is one more requester with one credit
       of its own. The order between ports is free, and each port
       receives its responses in the order its requests were granted.
   * - Page requests of several ports
     - One page request is in the central pipeline at a time. The order
       of records and answers between ports is free. Within a port it
       is the order of the requests.
   * - Page request and an invalidation or SYNC
     - The request uses the context the context stage holds when it
       passes. SYNC step 2 waits for every page request that entered
       the context stage before the SYNC's invalidations (see `Order
       with invalidations and SYNC`_).
   * - Page request and a ring disable, a full ring or a write error
     - See `Page-request queue`_. A request whose outcome is decided in
       the cycle PQ_CTRL.EN is written or in the cycle after it may see
       either value of EN. A request whose outcome meets a record
       write's error response in one cycle is treated as if it came
       just before the error, so a record queued then is turned into an
       automatic answer at once.
   * - Page request or fault and a head write on a full ring
     - The free-slot count follows PQ_HEAD and FQ_HEAD one cycle late. A
       request or fault decided in the first cycle in which the head
       register reads its new value may still find the ring full.
   * - PRGR and a full response buffer
     - The PRGR completes without a response and sets PRGR_FULL. A
       buffer entry freed by a response handshake in the cycle the PRGR
       executes may or may not be used by it, and so may an entry whose
       reservation ends in that cycle because its request is dropped. A
       reservation that ends with the OKAY of its record's write in that
       cycle counts as free.
   * - PRGR and a waiting SYNC
     - See `PRGR`_.
   * - Quiesce and page requests
     - See `Q-channel`_. A request presented during the drain, or
       waiting in a buffer, or a response waiting, denies the quiesce.
   * - Faults of several requests
     - Each fault gets its own slot, and records are written in the
       order of reservation. The order between faults of different
       ports is free.
   * - Counter event and counter write
     - A register write acts in its access cycle, the cycle in which
       ``apb_penable`` is high. An event is dated by the cycle in which
       its counter counts it (see `Performance counters`_). A write to
       the counter loses the events dated in its access cycle and keeps
       those dated later, and a read returns those dated before its
       access cycle. A write therefore loses the translations whose
       handshake falls in its setup cycle and keeps those of its access
       cycle, and a read of XLATE_Pp returns the handshakes up to two
       cycles before its access cycle.
   * - Status event and W1C write
     - A status bit that its event sets in the access cycle of a write
       that clears it stays set. IRQ_STATUS.FAULT and IRQ_STATUS.PRQ are
       set in the cycle after the B handshake of the record's write, so
       they stay set when that handshake falls in the write's setup
       cycle or later.

Targets
-------

Every target below is measured by ``make test``, which prints each
figure next to its limit.

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - Target
     - Requirement
     - Measurement
   * - Latency
     - A micro-TLB hit adds at most one cycle on AR or AW, and a
       main-TLB hit adds at most ten.
     - Added latency as defined in `Latency`_, on AR and AW, alone and
       with four ports missing in one cycle.
   * - Throughput
     - With all four ports streaming 256-byte bursts and each port
       moving to a new 4 KiB page every sixteen bursts, downstream
       address issue reaches at least 95% of the untranslated rate
       against a 150-cycle memory model.
     - Downstream AR and AW handshakes per cycle, against the same
       traffic with every context in BYPASS mode and the micro-TLBs
       warm.
   * - Walk efficiency
     - On a nested Sv48x4 workload with page locality, average walker
       reads per main-TLB miss stay at or below three.
     - WALK_READ / (TLB_LOOKUP - TLB_HIT).
   * - Activity
     - On a trace that is 90% idle, unit clock enables are off for at
       least 90% of idle cycles, and on the streaming workload the main
       TLB makes at most one SRAM read per eight translations.
     - IDLE_GATED over the idle cycles of the trace, and TLB_SRAM_READ
       over the sum of XLATE_Pp.

The walk-efficiency workload (``make test``, ``top_perf``
WalkEfficiency) has four nested Sv48x4 devices, one on each port, that
share one VMID, one ASID and their stage-1 and stage-2 tables. Each
device reads 64 bytes at offsets 0 and 2 KiB of each of 48 consecutive
4 KiB pages, starting with cold caches, with CTRL.PF_DIST = 2 and a
150-cycle memory. Its stage-1 leaves are 4 KiB pages in two 2 MiB
stage-2 leaves.

The activity trace (``make test``, ``top_perf`` IdleActivity) runs on
one Sv39 device with CTRL.PF_DIST = 1, IDLE_HYST at its reset value of
16 and a 150-cycle memory. It has six periods. Each reads 256 bytes
from each of four 4 KiB pages not used before on ports 0 and 1, writes
64 bytes to each of them on ports 2 and 3, and then stays idle until
the trace so far is 90% idle. On average a period holds about 460
cycles that are not idle and 4,170 idle cycles. The activity target
applies to this trace at IDLE_HYST = 16. Every enable stays on for
IDLE_HYST cycles after its unit's last activity, so a trace with
shorter gaps or a larger IDLE_HYST gives a smaller share of gated idle
cycles.

An idle cycle of a trace is one in which no upstream transaction, APB
transfer, command or fault record is outstanding.

A main-TLB hit that meets no other request at the arbiter adds 6
cycles on AR and AW (``make test``, suite ``top_latency``), and 8 on AR
when it needs a second probe (suite ``top_ports``). When four ports miss
in the same cycle, arbitration adds up to three cycles to the last of
them. Four hits of one probe each add 6 to 9 cycles, measured on AR for
4 KiB pages and on AR and AW for 2 MiB pages with the size predictor on
2 MiB (suite ``top_ports``). Four hits that need a second probe miss the
target of ten cycles, because the set-associative array serves one
probe per cycle and the four requests take up to eight reads in a row.
On AR and on AW alike, 2 MiB pages with the predictor on 4 KiB and 4 KiB
pages with the predictor on 2 MiB add 13, 8, 9 and 12 cycles on ports 0
to 3 (suite ``top_ports_second_probe``, a known issue).
