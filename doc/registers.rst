The APB byte address is ``paddr[19:0]``. Bits [19:16] select a window and bits [15:2] the
32-bit word inside it, so the byte address of a register is window x 0x10000 + offset x 4. Only
word-aligned accesses with all four ``pstrb`` bits set are defined. Unused bits read as 0 and
reads of unassigned offsets return 0. Counters are 32 bits and wrap, except where a lo/hi pair is
given. Reading the lo word of a pair latches the hi word, so read lo first. RO marks a read-only
register, W1C a bit cleared by writing one. Registers and tables are in the core domain and return
to their reset values on a core reset, except ``SESSION``.

Software sees these registers through ``sw/afa_regs.h``.

To bring the adapter up, you release both resets, write the ``CSR`` mode and timer registers, fill
the system-port, group, flow and multicast tables and the weights, and set ``CONTROL.enable``.
Traffic is accepted once ``STATUS.running`` reads 1 and the links are up (``LINK_UP``). Age-out is
timed only while ``STATUS.running`` is 1, so the tables can take as long as you need.

A few reset values depend on the build size, so that every register is safe without being written.
They are derived from the sizes in ``afa_pkg`` and listed below for both builds.

.. list-table::
   :header-rows: 1
   :widths: 30 30 20 20

   * - Register
     - Reset value
     - Full size
     - Reduced
   * - ``afa_ibuf.DEPTH_LIMIT``
     - 1,024 cells, or seven eighths of the ingress buffers if that is smaller
     - 1,024
     - 448
   * - ``afa_esched.IDLE_BUDGET``
     - half a unit for each egress buffer
     - 3,072
     - 1,024
   * - ``afa_ebuf.FULL_LEVEL``
     - the reset ``RESERVE`` (40) plus three quarters of the egress buffers
     - 4,648
     - 1,576
   * - ``afa_ebuf.PORT_THRESHOLD``
     - 1,024 cells from 4,096 egress buffers up, else 128
     - 1,024
     - 128

The reduced column holds for ``SIZE_SMALL`` and ``SIZE_LAYOUT``, which both have 512 ingress and
2,048 egress buffers. The full-size build has 16,384 and 6,144.

The depth limit must let one VOQ request what the links carry over a refresh period and a credit
round trip. It stops short of the whole ingress buffer to leave room for the other VOQs. The
``IDLE_BUDGET`` figures are in units of 64 bytes. ``FULL_LEVEL`` stops every port's shaper while the
egress buffer runs low, and it must leave room below it for the idle credit that sources can still
spend and for the credit already granted. The egress buffer guide (Sizing the buffer level) gives
the rule that the two reset values meet and that you follow when you change either of them,
``RESERVE`` or the shaper rates.


Window 0, afa_csr
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Offset
     - Register
     - Fields and reset value
   * - ``0x000``
     - ``ID``
     - RO 0x41464131
   * - ``0x001``
     - ``CONTROL``
     - [0] enable, [1] mesh_mode
   * - ``0x002``
     - ``ADAPTER``
     - [7:0] adapter_id, [16:8] system_size (default 2)
   * - ``0x003``
     - ``ACTIVE_LINKS``
     - [23:0], default all ones for the links present
   * - ``0x004``
     - ``PLANES``
     - [2:0] plane_count (default 1), [11:8] class_count (default 8)
   * - ``0x005``
     - ``SESSION``
     - [7:0], APB domain, incremented at every core reset exit, writable
   * - ``0x006``
     - ``STATUS``
     - RO [0] running, [1] core in reset
   * - ``0x008``
     - ``REFRESH_CYCLES``
     - [15:0] default 425
   * - ``0x009``
     - ``GAP_TIMEOUT``
     - [15:0] default 1700
   * - ``0x00A``
     - ``OPEN_TIMEOUT``
     - [19:0] default 27200
   * - ``0x00B``
     - ``SKEW_HOLD``
     - [15:0] default 1275
   * - ``0x00C``
     - ``LINK_UP_CYCLES``
     - [19:0] default 4250
   * - ``0x00D``
     - ``REACH_TIMEOUT``
     - [19:0] default 4250
   * - ``0x00E``
     - ``AGE_OUT``
     - [23:0] cycles an unreachable destination waits before it ages out, timed only while
       ``STATUS.running`` is 1, default 42500
   * - ``0x00F``
     - ``QUIET_CYCLES``
     - [19:0] default 1700
   * - ``0x010``
     - ``PACK_HOLD``
     - [3:0] default 2
   * - ``0x011``
     - ``IDLE_FORFEIT``
     - [7:0] refresh periods a VOQ stays quiet before it forfeits its idle credit, 0 never,
       default 8
   * - ``0x014``
     - ``IRQ_STATUS0``
     - W1C, bit 4*(w-1)+i = events_<unit of window w>[i] for windows 1..8
   * - ``0x015``
     - ``IRQ_STATUS1``
     - W1C, windows 9..10 the same way (bits 0..7)
   * - ``0x016``
     - ``IRQ_MASK0``
     - 1 enables the bit into irq, default 0
   * - ``0x017``
     - ``IRQ_MASK1``
     - mask of ``IRQ_STATUS1``, 1 enables the bit into irq, default 0
   * - ``0x018``
     - ``INJECT``
     - [2:0] target (afa_inject_target_e), [3] double_bit, writing [4]=1 arms (one-cycle cfg pulse inject.arm)

Window 1, afa_pkt_in
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Offset
     - Register
     - Fields and reset value
   * - ``0x000``
     - ``CLASS_MAP``
     - [3c+2:3c] VOQ offset of class c, default identity
   * - ``0x010/0x011``
     - ``RX_PACKETS lo/hi``
     - counter
   * - ``0x012``
     - ``DROP_UNMAPPED``
     - counter
   * - ``0x013``
     - ``DROP_DEPTH``
     - counter
   * - ``0x014``
     - ``DROP_RESERVE``
     - counter
   * - ``0x015``
     - ``TRUNCATED``
     - counter
   * - ``0x016``
     - ``ABORTED``
     - counter
   * - ``0x017``
     - ``DROP_AGED``
     - counter of unicast packets refused because their destination had aged out
   * - ``0x018/0x019``
     - ``RX_BYTES lo/hi``
     - counter
   * - ``0x01A``
     - ``DROP_CLASS``
     - counter of packets refused because their class was not below ``PLANES.class_count``
   * - ``0x1000 + sysport``
     - ``SYSPORT``
     - [11] valid, [10:0] VOQ base; sysport = {adapter, port}; table cleared (valid 0) by core reset

Window 2, afa_ibuf
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Offset
     - Register
     - Fields and reset value
   * - ``0x000``
     - ``FREE_BUFFERS``
     - RO
   * - ``0x001``
     - ``RESERVE``
     - free buffers below which a packet is refused, counted as the interface specification
       gives (Admission and queueing), default 43. A write below 43 stores 43, the least value
       with which every admitted packet finds a buffer for each of its cells
   * - ``0x002``
     - ``DEPTH_LIMIT``
     - per-VOQ limit in cells, default 1024 (reduced build: 448)
   * - ``0x010``
     - ``ECC_CORRECTED``
     - counter
   * - ``0x011``
     - ``ECC_UNCORRECTABLE``
     - counter
   * - ``0x012``
     - ``POINTER_REPAIRED``
     - counter

Window 3, afa_req
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Offset
     - Register
     - Fields and reset value
   * - ``0x000``
     - ``STATUS_SENT``
     - counter
   * - ``0x001``
     - ``PRIORITY_SENT``
     - status cells sent from the priority queue for a VOQ that went from idle to backlogged
   * - ``0x002``
     - ``FORFEIT_REQUESTS``
     - forfeits of idle credit asked of ``afa_isched``
   * - ``0x003``
     - ``FORFEITS_DEFERRED``
     - every dormant VOQ of a group that is not sent at the visit, with or without credit to
       forfeit, also while the adapter is stopped or the group has no valid ``GROUP`` entry
   * - ``0x004``
     - ``EARLY_SENT``
     - status cells sent early because their group grew by ``STATUS_STEP`` units
   * - ``0x005``
     - ``STATUS_STEP``
     - [6:0] growth in 64-byte units that sends a group early, default 16, 0 turns early statuses
       off
   * - ``0x006``
     - ``STATUS_GAP``
     - [7:0] cycles per early status of one group, default 32, 0 for no limit
   * - ``0x1000 + group``
     - ``GROUP``
     - [0] valid, [8:1] destination adapter, [19:9] first remote flow; 256 groups (voqs/8), read as 0 after reset until written

Window 4, afa_isched
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Offset
     - Register
     - Fields and reset value
   * - ``0x000``
     - ``CLASS_WEIGHT``
     - [4c+3:4c] weight of class c, 1..15, 0 counts as 1, default 1
   * - ``0x001``
     - ``MC_WEIGHT``
     - [3:0] multicast weight against unicast, default 1
   * - ``0x010``
     - ``CELLS_SENT``
     - counter
   * - ``0x011``
     - ``CREDITS_ACCEPTED``
     - counter
   * - ``0x012``
     - ``CREDITS_IGNORED``
     - counter
   * - ``0x013``
     - ``FLUSHES``
     - counter
   * - ``0x014``
     - ``ABANDONED_CELLS``
     - counter of cells freed unsent, from packets abandoned toward an unreachable destination and
       from multicast packets that had already started on a lost link
   * - ``0x015``
     - ``FORFEITS``
     - forfeits of idle credit applied
   * - ``0x016``
     - ``FORFEITS_CANCELLED``
     - forfeits dropped because the VOQ was enqueued meanwhile
   * - ``0x017``
     - ``FORFEITED_UNITS``
     - units of credit forfeited, wraps
   * - ``0x1000 + voq``
     - ``CREDIT``
     - RO, C of the VOQ less the units it forfeited, so ``CREDIT`` − ``DEQUEUED`` is its credit
   * - ``0x2000 + voq``
     - ``DEQUEUED``
     - RO, Q of the VOQ

Window 5, afa_spray
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Offset
     - Register
     - Fields and reset value
   * - ``0x000``
     - ``DATA_CELLS``
     - counter
   * - ``0x001``
     - ``CTRL_CELLS``
     - counter
   * - ``0x002``
     - ``DROPPED_LINK_DOWN``
     - counter
   * - ``0x1000 + bucket``
     - ``MC_BUCKET``
     - [4:0] link of multicast flow-hash bucket (64), default bucket mod links. Hardware rewrites a bucket that names a link outside the set of up and active links while that set is not empty, also right after you write such a link

Window 6, afa_link
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Offset
     - Register
     - Fields and reset value
   * - ``0x000``
     - ``LINK_UP``
     - RO [23:0]
   * - ``0x010``
     - ``STATUS_QUEUE_DROPS``
     - counter, status cells dropped at a full status queue of ``afa_rxarb``
   * - ``0x011``
     - ``CREDIT_QUEUE_DROPS``
     - counter, credit cells for this adapter dropped at a full credit queue
   * - ``0x012``
     - ``REACH_QUEUE_DROPS``
     - counter, reachability cells dropped at a full reachability queue
   * - ``0x014``
     - ``STATUS_QUEUE_PEAK``
     - RO, most cells held by the status queue since reset, at most 32
   * - ``0x015``
     - ``CREDIT_QUEUE_PEAK``
     - RO, most cells held by the credit queue since reset, at most 16
   * - ``0x016``
     - ``REACH_QUEUE_PEAK``
     - RO, most cells held by the reachability queue since reset, at most 16
   * - ``0x1000 + 4*link + 0``
     - ``RX_CELLS``
     - every cell received whole with good checks, of every type, also while stopped
   * - ``0x1000 + 4*link + 1``
     - ``TX_CELLS``
     - every cell sent, control cells included
   * - ``0x1000 + 4*link + 2``
     - ``CRC_ERRORS``
     - (CRC and framing)
   * - ``0x1000 + 4*link + 3``
     - ``DOWN_COUNT``
     - counter

Window 7, afa_reach
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Offset
     - Register
     - Fields and reset value
   * - ``0x000``
     - ``PEER_RESETS``
     - counter
   * - ``0x1000 + 8*link + w``
     - ``REACH_ROW``
     - RO, reach bits [32w+31:32w] of the link's row

Window 8, afa_reorder
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Offset
     - Register
     - Fields and reset value
   * - ``0x000``
     - ``RELEASED``
     - counter
   * - ``0x001``
     - ``DUPLICATES``
     - counter
   * - ``0x002``
     - ``GAP_TIMEOUTS``
     - counter
   * - ``0x003``
     - ``OPEN_TIMEOUTS``
     - counter
   * - ``0x004``
     - ``STASH_USED``
     - RO
   * - ``0x005``
     - ``HOLD_CYCLES``
     - counter
   * - ``0x006``
     - ``RESYNCS``
     - counter
   * - ``0x007``
     - ``MC_TABLE_DROPS``
     - counter of multicast packets discarded because their first cell found the reassembly
       table full
   * - ``0x008``
     - ``INTAKE_STALLS``
     - counter of cycles a descriptor waited on ``rdesc`` after the clearing sweep

Window 9, afa_ebuf
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Offset
     - Register
     - Fields and reset value
   * - ``0x000``
     - ``FREE_BUFFERS``
     - RO
   * - ``0x001``
     - ``RESERVE``
     - default 40
   * - ``0x002``
     - ``PORT_THRESHOLD``
     - cells per port above which port_full is set, default 1,024 (reduced: 128), see the reset
       values above
   * - ``0x003``
     - ``CLASS_WEIGHT``
     - [4c+3:4c], default 1
   * - ``0x004``
     - ``FULL_LEVEL``
     - free buffers at or below which every port_full bit is set, default 4,648 (reduced: 1,576),
       see the reset values above
   * - ``0x005``
     - ``POLICE_START``
     - [15:0] units a flow may take beyond its grants after its adoption, default 288
   * - ``0x006``
     - ``POLICE_CEILING``
     - [15:0] units of unused grants a flow keeps, default the buffers above ``RESERVE`` in units,
       24,416 (reduced: 8,032)
   * - ``0x010/0x011``
     - ``TX_PACKETS lo/hi``
     - counter
   * - ``0x012``
     - ``POISON_DROPS``
     - packets
   * - ``0x013``
     - ``ECC_DROPS``
     - packets
   * - ``0x014``
     - ``ADMIT_DROPS``
     - packets refused at the reserve
   * - ``0x015``
     - ``ECC_CORRECTED``
     - counter
   * - ``0x016``
     - ``MC_UNMAPPED_DROPS``
     - multicast packets dropped because their group has no valid ``MC_PORT`` entry
   * - ``0x017``
     - ``POLICE_DROPS``
     - unicast packets refused because their flow had taken its credit
   * - ``0x1000 + group``
     - ``MC_PORT``
     - [5] valid, [4:0] egress port of a multicast group

Window 10, afa_esched
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Offset
     - Register
     - Fields and reset value
   * - ``0x000``
     - ``IDLE_BUDGET``
     - units of 64 bytes, default 3,072 (reduced: 1,024), see the reset values above
   * - ``0x001``
     - ``CLASS_WEIGHT``
     - [4c+3:4c], default 1
   * - ``0x002``
     - ``RESEND_WAIT``
     - [15:0] eighths of ``REFRESH_CYCLES`` after which a missing credit counts as lost while its
       source has no measured round trip, default 72 (see the credit protocol)
   * - ``0x010``
     - ``CREDITS_SENT``
     - credits granted
   * - ``0x011``
     - ``CREDIT_CELLS``
     - counter
   * - ``0x012``
     - ``RESENDS``
     - counter
   * - ``0x013``
     - ``ADOPTIONS``
     - counter
   * - ``0x014``
     - ``IDLE_TOTAL``
     - RO, idle credit of all flows in units, as checked against ``IDLE_BUDGET``
   * - ``0x015``
     - ``IDLE_PEAK``
     - RO, highest ``IDLE_TOTAL`` since reset
   * - ``0x016``
     - ``BUDGET_CUTS``
     - grants cut to R − G at ``IDLE_BUDGET``
   * - ``0x017``
     - ``CREDIT_DROPS``
     - credit cells dropped because their source became unreachable before they left
   * - ``0x1000 + flow``
     - ``FLOW``
     - [0] valid, [8:1] source adapter, [19:9] source VOQ, [24:20] port, [27:25] class; valid bits cleared by reset. The port must be the one that the source's ``SYSPORT`` entry gives the flow's packets, because their rounding is returned to the port that ``m_axis_tuser`` names
   * - ``0x2000 + port``
     - ``SHAPER_RATE``
     - [15:0] 2,048-byte credits per 65,536 cycles, 32 times the port's drain rate in bytes a
       cycle, rounded up, default 7530 (800 Gb/s at 425 MHz)
