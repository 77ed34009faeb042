..
   ============================================================================
   interface.rst : Nectarine-FMU ports, formats and registers
   ============================================================================

############################################
Nectarine-FMU Interface Specification
############################################


1 Overview
==========

Nectarine-FMU is a flow-monitoring offload engine for two 100 GbE receive
ports. Each received frame is time stamped, checked, parsed into a flow key and
a parsed-header record, and classified against 32,768 exact-match rules and 64
wildcard rules. The matching rule decides the fate of the frame. The frame can
be delivered whole, trimmed or as its parsed header to one of 16 host receive
rings, aggregated into a flow record, or dropped. Flow records live in external
DRAM (1,048,576 records of 64 bytes) behind a 512 KB write-back record cache,
and they are exported to the host rings on command or on timeout. Monitoring
software changes rules and exports records through a command ring in host
memory while traffic runs.

The block runs in one clock domain at 575 MHz and sustains 297.6 million frames
per second, one frame per cycle at the merge. The features are listed below.

* Two AXI4-Stream receive ports (512 bits) with no backpressure in operation.
* Frame checks with per-cause error counters and a 64-bit PTP time stamp per
  frame.
* Header walk over a 256-byte window: Ethernet, two VLAN tags, four MPLS
  labels, IPv4 with options, IPv6 with four extension headers, fragments,
  TCP, UDP, ICMP and ICMPv6.
* A four-way cuckoo exact table of 4 x 10,240 slots and an 8-entry stash,
  with one lookup per cycle and rule changes applied under traffic.
* 64 prioritized wildcard rules with prefix and field masks.
* Four record instructions (NetFlow, NetFlow Extended, TCP flag counters,
  inter-arrival times) with export, export-and-reset, invalidate and
  active and inactive timeouts.
* 16 receive rings and one completion ring written through a 512-bit AXI4
  master, with one level interrupt per ring.
* A 512-bit AXI4 master to the record DRAM and an AXI4-Lite register port.

The block diagram shows the units inside ``nfm_top`` and the top-level
interfaces.

::

   mac0_rx_* --+     +--------+  frames   +----------+  frame data  +---------+
   mac1_rx_* --+---->| nfm_rx |---------->| nfm_pbuf |------------->|         |--> m_host_aw/w/b
   ptp_time  --+     +--------+           +----------+              |         |
                         | descriptors                              |         |--> irq[16:0]
                         v                                          |         |
                    +-----------+   +-----------+   deliveries      | nfm_out |
                    | nfm_parse |-->| nfm_exact |------------------>|         |
                    +-----------+   | nfm_wild  |                   |         |
                                    +-----------+                   |         |
                                      ^       | updates             |         |
                            table ops |       v                     |         |
   m_host_ar/r <---->  +---------+    |   +------------+  exports   |         |
                       | nfm_cmd |----+   | nfm_rcache |----------->|         |
                       |         |------->| nfm_exec   |<---->  m_dram_*      |
                       |         |  ops   +------------+            |         |
                       |         |              ^                   |         |
                       |         |--------------|------------------>|         |
                       +---------+              |    completions    +---------+
                                         +------------+
                                         | nfm_export |
                                         +------------+

   s_csr_* <--> nfm_csr : settings, ring registers and counters of all units

Frames are written into the packet buffer (``nfm_pbuf``) as they arrive. A
descriptor carrying the first 256 bytes of the frame enters the pipeline at the
frame's last beat. The order in which descriptors leave the merge in ``nfm_rx``
is the merged order. Rule changes, settings commits and fences take effect at
points in this order.

Multi-byte fields of commands, ring entries, records and the parsed-header
record are little endian, except the addresses that the tables give in wire
order. In 512-bit data, byte 0 is carried in bits 7:0.


2 Clock and Reset
=================

2.1 Clock
---------

All ports are synchronous to ``clk`` (575 MHz, 1.739 ns). The MAC receive
FIFOs, the PTP clock, the register port and both AXI slaves deliver their
signals in this clock.

2.2 Resets
----------

The block has two reset inputs, both asynchronous and active low. ``rst_n``
resets all control state. It is asserted asynchronously and released
synchronously through a two-stage synchronizer inside the block. ``por_n`` is
the power-on reset. It clears only the in-frame flag of each receive port,
which ``rst_n`` leaves alone, and it is synchronized in the same way.

``por_n`` must be asserted together with ``rst_n`` at power-up and released no
later than ``rst_n``. Asserted on its own, ``por_n`` clears the in-frame flags
and nothing else, so ``rx_mac0_tready`` and ``rx_mac1_tready`` stay high. Its
only purpose is to give the flags a known value before the first ``rst_n``
release. When both resets are asserted together, as at power-up, both
``tready`` outputs fall at once.

When ``rst_n`` is asserted on its own, ``tready`` changes only at rising edges
of ``clk``. It is still high at the second rising edge after the assertion and
low after that edge. When ``rst_n`` falls less than a setup time before the
first edge, this can move one edge later. The in-frame flags follow the beats
transferred at these two or three edges. A frame whose last beat is among them
is abandoned whole and not counted, and a frame still open after them is cut
by the reset (section 4.4). After the reset ``tready`` rises at the rising edge
that ends initialization (section 2.3).

A reset by ``rst_n`` alone has the effects listed below.

* All registers return to their reset values (section 11), and all counters
  are cleared.
* The packet buffer, descriptor queues, rule table, stash, wildcard rules,
  record cache and miss trackers are empty.
* Records in DRAM keep their contents. Dirty lines of the record cache are
  lost, so software flushes the cache (section 7.5) before a planned reset.
* Frames, commands, exports and ring writes in progress are abandoned
  (section 13.10).
* The in-frame flags keep their values, so a port that was in the middle of
  a frame discards the rest of it after the reset (section 4.4).

2.3 Initialization
------------------

Initialization ends at most 300 cycles after ``rst_n`` is released. Until it
ends the block accepts no transfer on any port. ``rx_mac0_tready``,
``rx_mac1_tready``, ``s_csr_awready``, ``s_csr_wready`` and ``s_csr_arready``
are low, and neither AXI master issues a request. From the first cycle after
initialization all ports accept transfers.
``STATUS.ready`` is 1 from that cycle.

The exact table is cleared in the background during the first 10,240 cycles
after ``rst_n`` is released. Packets miss the exact table meanwhile, which
holds no rule anyway, and rule commands wait until the clear has ended.

The testbench and the system reset the AXI slaves (host memory and DRAM)
together with the block. A response to a transaction issued before the reset
must not arrive after it.


3 Ports
=======

3.1 Clock, Reset and Time
-------------------------

The clock, reset and time inputs are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 6 6 70

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 575 MHz.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low. Released synchronously inside.
   * - ``por_n``
     - in
     - 1
     - Power-on reset, active low. Clears the in-frame flags only.
       Asserted with ``rst_n`` at power-up.
   * - ``ptp_time``
     - in
     - 64
     - Time in nanoseconds from the PTP clock. Must not decrease.

3.2 Receive Ports
-----------------

Each port ``P`` (0 and 1) is an AXI4-Stream sink. A beat is transferred in a
cycle where ``macP_rx_tvalid`` and ``rx_macP_tready`` are both high. The
signals of one port are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 6 6 66

   * - Port
     - Dir
     - Width
     - Description
   * - ``macP_rx_tdata``
     - in
     - 512
     - Frame data.
   * - ``macP_rx_tkeep``
     - in
     - 64
     - Byte enables, bit i for byte i.
   * - ``macP_rx_tlast``
     - in
     - 1
     - Last beat of the frame.
   * - ``macP_rx_tuser``
     - in
     - 1
     - MAC error flag. Valid on the last beat only.
   * - ``macP_rx_tvalid``
     - in
     - 1
     - Beat valid.
   * - ``rx_macP_tready``
     - out
     - 1
     - Low in reset and initialization, high at all other times. Falls at
       a rising clock edge after ``rst_n`` alone is asserted (section 2.2).

Frames arrive without FCS. The MAC FIFO holds its data while ``tready`` is low.
In operation ``tready`` stays high, so the block applies no flow control toward
the wire.

3.3 Register Port
-----------------

The register port is an AXI4-Lite slave with 16-bit byte addresses and 32-bit
data. Its signals are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 6 6 66

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_csr_awaddr``
     - in
     - 16
     - Write address. Bits 1:0 are ignored.
   * - ``s_csr_awprot``
     - in
     - 3
     - Ignored.
   * - ``s_csr_awvalid``, ``s_csr_awready``
     - in, out
     - 1
     - Write address handshake.
   * - ``s_csr_wdata``
     - in
     - 32
     - Write data.
   * - ``s_csr_wstrb``
     - in
     - 4
     - Byte strobes. Bytes with a low strobe are not written.
   * - ``s_csr_wvalid``, ``s_csr_wready``
     - in, out
     - 1
     - Write data handshake.
   * - ``s_csr_bresp``
     - out
     - 2
     - Always OKAY (0).
   * - ``s_csr_bvalid``, ``s_csr_bready``
     - out, in
     - 1
     - Write response handshake.
   * - ``s_csr_araddr``
     - in
     - 16
     - Read address. Bits 1:0 are ignored.
   * - ``s_csr_arprot``
     - in
     - 3
     - Ignored.
   * - ``s_csr_arvalid``, ``s_csr_arready``
     - in, out
     - 1
     - Read address handshake.
   * - ``s_csr_rdata``
     - out
     - 32
     - Read data.
   * - ``s_csr_rresp``
     - out
     - 2
     - Always OKAY (0).
   * - ``s_csr_rvalid``, ``s_csr_rready``
     - out, in
     - 1
     - Read data handshake.

``awready``, ``wready`` and ``arready`` are low in reset and initialization.
``bvalid`` and ``rvalid`` are low in reset. Register access rules are given in
section 11.1.

3.4 Host Master
---------------

The host master is an AXI4 master with 64-bit addresses, 512-bit data and 5-bit
IDs. Its write channels carry ring entries and its read channels fetch
commands. Its signals are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 6 6 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_host_awid``
     - out
     - 5
     - Ring number 0 to 16.
   * - ``m_host_awaddr``
     - out
     - 64
     - Beat address, 64-byte aligned.
   * - ``m_host_awlen``
     - out
     - 8
     - Beats minus 1, 0 to 15.
   * - ``m_host_awsize``, ``m_host_awburst``
     - out
     - 3, 2
     - 6 (64 bytes) and 1 (INCR).
   * - ``m_host_awlock``, ``m_host_awcache``, ``m_host_awprot``
     - out
     - 1, 4, 3
     - 0, 0011 and 000.
   * - ``m_host_awvalid``, ``m_host_awready``
     - out, in
     - 1
     - Write address handshake.
   * - ``m_host_wdata``, ``m_host_wstrb``
     - out
     - 512, 64
     - Write data and byte strobes (section 8.4).
   * - ``m_host_wlast``
     - out
     - 1
     - Last beat of the burst.
   * - ``m_host_wvalid``, ``m_host_wready``
     - out, in
     - 1
     - Write data handshake.
   * - ``m_host_bid``, ``m_host_bresp``
     - in
     - 5, 2
     - Write response. SLVERR and DECERR are counted (section 11.8).
   * - ``m_host_bvalid``, ``m_host_bready``
     - in, out
     - 1
     - Write response handshake.
   * - ``m_host_arid``
     - out
     - 5
     - Always 17 (command fetch).
   * - ``m_host_araddr``
     - out
     - 64
     - Command address, 64-byte aligned.
   * - ``m_host_arlen``
     - out
     - 8
     - Commands minus 1, 0 to 3.
   * - ``m_host_arsize``, ``m_host_arburst``
     - out
     - 3, 2
     - 6 and 1 (INCR).
   * - ``m_host_arlock``, ``m_host_arcache``, ``m_host_arprot``
     - out
     - 1, 4, 3
     - 0, 0011 and 000.
   * - ``m_host_arvalid``, ``m_host_arready``
     - out, in
     - 1
     - Read address handshake.
   * - ``m_host_rid``, ``m_host_rdata``, ``m_host_rresp``
     - in
     - 5, 512, 2
     - Read data, one command per beat.
   * - ``m_host_rlast``
     - in
     - 1
     - Last beat of the burst.
   * - ``m_host_rvalid``, ``m_host_rready``
     - in, out
     - 1
     - Read data handshake.

No burst of either direction crosses a 4 KB boundary. Write data of a burst
follows the order of the write addresses, and the block may present write data
before its address. The block may hold ``bready`` or ``rready`` low for some
cycles. In reset and initialization all valid and ready outputs are low.

3.5 DRAM Master
---------------

The DRAM master has the same signals as the host master, named ``m_dram_*``,
with 7-bit IDs. Its use is given in section 10. The field values that differ
from the host master are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Field
     - Value
   * - ``m_dram_arid``
     - Miss tracker number, 0 to 63.
   * - ``m_dram_awid``
     - 64 plus the write-back buffer slot, 64 to 127.
   * - ``m_dram_arlen``, ``m_dram_awlen``
     - 0 (one beat per record).
   * - ``m_dram_wstrb``
     - All ones.

3.6 Interrupts
--------------

``irq[16:0]`` are level outputs, one per ring. ``irq[r]`` is
``IRQ_STATUS[r] & IRQ_ENABLE[r]``. Bits 0 to 15 belong to the receive rings and
bit 16 to the completion ring, and bit 16 also carries the enabled error status
(section 11.8). All bits are low in reset.


4 Receive
=========

4.1 Frames and Time Stamps
--------------------------

A frame is the sequence of accepted beats of one port up to and including a
beat with ``tlast`` high. The frame length is the number of bytes whose
``tkeep`` bit is set, summed over the beats. The time stamp of a frame is the
value of ``ptp_time`` in the cycle its first beat is accepted.

Each port writes its frames into the packet buffer. At the last beat the frame
is checked, and a frame that passes goes into its port's descriptor queue. A
frame is counted in ``RX_FRAMES[port]`` when its last beat is accepted, and it
is then counted once more in exactly one fate (section 12).

4.2 Frame Checks
----------------

A frame that fails a check is dropped at its last beat, its cells are freed and
one error counter of its port is incremented. When several checks fail, the
first cause in the table below is counted. The checks are listed in order of
priority.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Cause
     - Counter
     - Condition
   * - Reset cut
     - ``ERR_RESET_CUT``
     - The tail of a frame cut by a reset (section 4.4).
   * - MAC error
     - ``ERR_MAC``
     - ``tuser`` is high on the last beat.
   * - Malformed keep
     - ``ERR_KEEP``
     - A beat other than the last has ``tkeep`` not all ones, or the last
       beat has ``tkeep`` zero or not contiguous from bit 0.
   * - Runt
     - ``ERR_RUNT``
     - Frame length below 60 bytes.
   * - Oversize
     - ``ERR_OVERSIZE``
     - Frame length above ``MAX_FRAME``. Lengths above 16,383 count as
       oversize.

A frame is checked against the ``MAX_FRAME`` value in force when its first beat
is accepted. After a commit that changes ``MAX_FRAME`` (section 11.4), frames
whose first beat is accepted after ``STATUS.commit_pending`` has cleared use
the new value, and frames that started before the ``COMMIT`` write use the old
one.

4.3 Overload
------------

A frame that passes its checks can still be dropped for overload at its last
beat. It is counted in ``OVERLOAD_NO_CELL[port]`` if a cell it needed was not
available, otherwise in ``OVERLOAD_FIFO[port]`` if its port's descriptor queue
was full. Check failures take priority over overload. A frame dropped for
overload has its cells freed.

4.4 In-Frame Flag and Reset Cut
-------------------------------

Each port has an in-frame flag. It is set by an accepted beat without ``tlast``
and cleared by an accepted beat with ``tlast``. ``por_n`` clears it and
``rst_n`` does not. When initialization ends after a reset and the flag of a
port is set, the port accepts and discards beats up to and including the next
beat with ``tlast``. That frame is counted once in ``RX_FRAMES[port]`` and once
in ``ERR_RESET_CUT[port]``, and no part of it is buffered or classified.

4.5 Merge
---------

The merge takes descriptors from the two port queues round robin and emits at
most one per cycle. Frames of one port keep their arrival order in the merged
order. The merge also inserts two kinds of marker, which take one slot each and
carry no frame:

* the commit marker of a settings commit (section 11.4);
* the rule mark of a rule mark request (section 13.1).

A rule mark is placed behind every frame whose last beat was accepted on either
port in or before the cycle of its request. At most two rule marks wait at a
time. A request made while two are waiting joins the newer one, so rule marks
never outnumber requests. Markers do not change the order of the frames around
them. A rule mark is not classified, counted or delivered.


5 Parsing
=========

5.1 Parse Window
----------------

The parser sees the first 256 bytes of the frame (the parse window, one buffer
cell). The limit of a frame is the smaller of its length and 256. A header is
parsed only if it ends at or before the limit. A header that does not sets the
``truncated`` flag and ends the walk. The packet is still classified with the
fields found so far, and a header that was not parsed contributes no field.

No checksum, IP total length or payload length is checked, so frames padded by
the MAC parse normally.

5.2 Header Walk
---------------

The walk starts with the 14-byte Ethernet header and follows the type fields.
The rules of each step are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Header
     - Rule
   * - Ethernet type
     - 0x8100 and 0x88A8 are VLAN tags, 0x8847 and 0x8848 are MPLS, 0x0800 is
       IPv4 and 0x86DD is IPv6. Any other value ends the walk as non-IP.
   * - VLAN tag
     - 4 bytes (TCI, next type). Up to two tags. A third tag ends the walk
       with ``malformed`` set.
   * - MPLS label
     - 4 bytes. Up to four labels. The label with the bottom-of-stack bit set
       is followed by IPv4 if the next nibble is 4, IPv6 if it is 6, and
       otherwise the walk ends as non-IP. A fourth label without
       bottom-of-stack sets ``malformed`` and ends the walk.
   * - IPv4
     - IHL x 4 bytes. Version not 4 or IHL below 5 sets ``malformed`` and ends
       the walk. IHL above 5 sets ``ipv4_options``, and the options are
       skipped. A header whose options end past the limit is not parsed, so
       it sets ``truncated`` alone.
   * - IPv4 fragment
     - MF set or fragment offset not zero sets ``fragment``. Offset not zero
       sets ``later_fragment``.
   * - IPv6
     - 40 bytes. Version not 6 sets ``malformed`` and ends the walk.
   * - IPv6 extension
     - Hop-by-Hop (0), Routing (43) and Destination Options (60) are
       (length + 1) x 8 bytes, Fragment (44) is 8 bytes and Authentication
       (51) is (length + 2) x 4 bytes. Up to four are walked in any order. A
       fifth ends the walk with ``malformed`` set. No Next Header (59) ends
       the walk. Any other value is the upper-layer protocol.
   * - IPv6 fragment
     - The Fragment header sets ``fragment``, and a fragment offset not zero
       sets ``later_fragment``.
   * - TCP
     - Data offset x 4 bytes. A data offset below 5 sets ``malformed``.
       Gives ports and flags.
   * - UDP
     - 8 bytes. Gives ports.
   * - ICMP
     - 8 bytes (protocol 1). Gives type and code.
   * - ICMPv6
     - 4 bytes (protocol 58). Gives type and code.

The IP protocol (``ip_proto``) is the IPv4 protocol field, or for IPv6 the
next-header value at the point where the walk ended. A later fragment has no
transport header, so the walk ends after its IPv4 header or IPv6 Fragment
header, its ports are zero and ``l4_valid`` is clear.

The IPv4, IPv6 and TCP headers are checked in three steps. If their fixed part
(20, 40 and 20 bytes) does not fit the limit, ``truncated`` is set. Otherwise
the version, IHL or data offset is checked for ``malformed``. Last, the full
length is compared with the limit.

5.3 Flow Key
------------

The flow key (``flow_key_t``) is 311 bits. Its fields are listed below with
their bit positions in the packed key, which the exact-table hash uses.

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - Field
     - Bits
     - Value
   * - ``l3_type``
     - 310:309
     - 0 none, 1 IPv4, 2 IPv6 (an IP header was parsed).
   * - ``ip_proto``
     - 308:301
     - IP protocol after the extension headers. 0 when no IP header was
       parsed.
   * - ``src_addr``
     - 300:173
     - Source address as a 128-bit number, first wire byte in bits 127:120.
       IPv4 uses the mapped form ::ffff:a.b.c.d (bits 47:32 are 0xFFFF).
       Zero when no IP header was parsed.
   * - ``dst_addr``
     - 172:45
     - Destination address, same form.
   * - ``src_port``
     - 44:29
     - TCP or UDP source port. 0 for ICMP, ICMPv6, later fragments, other
       protocols and a transport header that was not parsed.
   * - ``dst_port``
     - 28:13
     - TCP or UDP destination port. ICMP and ICMPv6 give type x 256 + code.
       Otherwise as ``src_port``.
   * - ``rx_port``
     - 12
     - Ingress port.
   * - ``vlan_id``
     - 11:0
     - VLAN ID of the outer tag, 0 if untagged.

Two settings in ``KEY_CTRL`` can remove fields from the key, so that one rule
covers both ports or all VLANs. Bit 0 zeroes ``rx_port`` and bit 1 zeroes
``vlan_id``. Both apply to the key used by the exact and the wildcard lookup. A
rule whose key has a removed field set to a value other than zero cannot match.

5.4 Parsed-Header Record
------------------------

The parsed-header record (``phdr_t``) is 48 bytes. It is the payload of a
header delivery. Its bytes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Bytes
     - Field
     - Value
   * - 0-1
     - ``flags``
     - Walk flags, table below.
   * - 2-3
     - ``ethertype``
     - Last type field walked. After an MPLS stack with an IP payload it is
       0x0800 or 0x86DD. After one with a non-IP payload it stays 0x8847 or
       0x8848.
   * - 4-5
     - ``vlan_tci``
     - TCI of the outer VLAN tag, 0 if untagged.
   * - 6
     - ``l3_offset``
     - Offset of the IP header from the frame start when the walk reached an
       IP header, also one that is truncated or malformed. 0 otherwise.
   * - 7
     - ``l4_offset``
     - Offset of the upper-layer header, whatever its protocol, when the IP
       header and the extension headers were walked up to it, the packet is
       not a later fragment, the protocol is not 59 and the header starts
       before the limit. 0 otherwise.
   * - 8
     - ``ip_proto``
     - As in the flow key.
   * - 9
     - ``ttl``
     - IPv4 TTL or IPv6 hop limit, 0 without IP.
   * - 10
     - ``tos``
     - IPv4 TOS or IPv6 traffic class, 0 without IP.
   * - 11
     - ``tcp_flags``
     - TCP flags byte (CWR in bit 7 down to FIN in bit 0). 0 unless
       ``l4_valid`` and TCP.
   * - 12-13
     - ``src_port``
     - As in the flow key.
   * - 14-15
     - ``dst_port``
     - As in the flow key.
   * - 16-31
     - ``src_addr``
     - Source address, 16 bytes in wire order (IPv4 in the mapped form, byte
       26 and 27 are 0xFF).
   * - 32-47
     - ``dst_addr``
     - Destination address, same form.

The ports and addresses are taken before the ``KEY_CTRL`` masks, which do not
affect them. The bits of ``flags`` are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``vlan_count``
     - VLAN tags walked, 0 to 2.
   * - 4:2
     - ``mpls_count``
     - MPLS labels walked, 0 to 4.
   * - 6:5
     - ``l3_type``
     - As in the flow key.
   * - 7
     - ``ipv4_options``
     - IPv4 header longer than 20 bytes.
   * - 10:8
     - ``ext_count``
     - IPv6 extension headers walked, 0 to 4.
   * - 11
     - ``fragment``
     - The packet is a fragment.
   * - 12
     - ``later_fragment``
     - The fragment offset is not zero.
   * - 13
     - ``l4_valid``
     - A TCP, UDP, ICMP or ICMPv6 header was parsed, and the ports come
       from it.
   * - 14
     - ``truncated``
     - A header ended beyond the limit of the window.
   * - 15
     - ``malformed``
     - The walk met a header it does not accept (section 5.2).


6 Classification
================

6.1 Action Word
---------------

A rule's action is given by software as a 64-bit little-endian action word in
commands and in ``DEFAULT_ACTION``. Its fields are listed below. Bits not
listed are ignored and should be written as zero.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Bits
     - Field
     - Value
   * - 2:0
     - kind
     - 0 whole, 1 trim, 2 header, 3 record, 4 drop. 5 to 7 are invalid.
   * - 7:4
     - channel
     - Receive ring for deliveries, export ring for records.
   * - 21:8
     - trim length
     - Bytes kept by a trim action.
   * - 25:24
     - instruction
     - 0 NetFlow, 1 NetFlow Extended, 2 TCP flag counters, 3 inter-arrival.
   * - 51:32
     - record index
     - Record updated by a record action, 0 to 1,048,575. A build with a
       smaller ``RECORD_COUNT`` takes the index modulo ``RECORD_COUNT``.

A command that carries an invalid kind completes with bad argument. A
``DEFAULT_ACTION`` with an invalid kind acts as drop.

6.2 Match Resolution
--------------------

Each descriptor other than a commit marker is looked up in the exact table and
the wildcard rules at the same read point (section 6.3). An exact hit wins.
Without one, the lowest-numbered valid wildcard rule that matches wins. Without
either, the default action applies. The match source is recorded in each
delivery (1 exact, 2 wildcard, 0 default) and counted in ``EXACT_HIT``,
``WILD_HIT`` or ``DEFAULT_HIT``.

The action then decides the fate of the frame, as listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Kind
     - Result
   * - whole
     - The frame is delivered to ring *channel* as a whole-frame entry.
   * - trim
     - The first min(trim length, frame length) bytes are delivered as a
       trimmed entry. A trim length of 0 gives an entry with no payload.
   * - header
     - The parsed-header record is delivered as a header entry.
   * - record
     - The record *record index* is updated with *instruction*, *channel*,
       the frame length, the time stamp and the TCP flags. The frame is
       counted as aggregated.
   * - drop
     - The frame is counted as dropped by rule.

A delivery can still be dropped at its ring (section 8.5).

6.3 Exact Table
---------------

The exact table has four ways of 10,240 slots and a stash of 8 entries. A slot
holds a valid bit, a 311-bit key and an action. 32,768 rules fill the slots to
80 %.

Each way *w* has its own H3 hash of the flow key. The hash value *h* is 14
bits. Bit *j* of *h* is the exclusive OR, over all key bits *i* (0 to 310) that
are 1, of bit *j* of row *i* of the matrix of way *w*. The slot index is (*h* x
5) >> 3, in the range 0 to 10,239. The four matrices are the constant table
``rtl/nfm_hash_table.sv``, generated with a fixed seed by
``tools/gen_hash_table.py``. The function ``matrices()`` of that script returns
the four matrices, each as a list of 311 rows, row *i* being a 14-bit integer
for key bit *i* in the bit numbering of section 5.3. A reference model imports
that function.

A build for layout or a small proof can have fewer slots per way
(``EXACT_WAY_DEPTH``) and fewer stash entries (``EXACT_STASH_DEPTH``). The
depth *D* of such a build is a power of two below 16,384, and its slot index is
*h* >> (14 - log2 *D*), the upper log2 *D* bits of the same hash. For *D* = 256
the index is bits 13:6 of *h*. Slot indices and stash entry numbers keep their
full width at every port, with the upper bits zero.

A key hits when a valid slot at its index in one of the ways, or a valid stash
entry, holds the same 311-bit key. A key is held at most once, except during a
displacement or a stash move (section 6.4) when a moved rule is briefly held
twice with the same action.

A lookup reads the four ways, the stash and the wildcard rules in one pipeline
stage, the read point. Packets and table writes pass the read point one per
cycle in one stream. A table write takes effect at its place in that stream, so
a packet before it sees the old table and a packet after it sees the new one. A
slot or a wildcard rule is written in one cycle, so no packet sees it half
written.

6.4 Rule Insertion
------------------

An exact add runs the steps below. All the reads come before any write.

1. If the key is already held in a way or the stash, the add completes with
   exists and the table is unchanged.
2. If one of the key's four slots is free, the rule is written to the free
   slot of the lowest-numbered way.
3. Otherwise, if a stash entry is free, the rule is written to the
   lowest-numbered free stash entry. Nothing is moved.
4. Otherwise four walks search for a displacement path, a list of slots
   s0, s1, ..., sd in which the rule of each slot s(k-1) moves to s(k), one
   of its own slots, and sd is free. Walk n starts with s0 at the key's slot
   in way n. At each step a walk reads the slots of the rule it would move.
   A free one ends the path, and of several the one in the lowest-numbered
   way is taken. Otherwise walks 0 and 1 go on through the lowest-numbered
   way whose slot is not already on the walk's path, and walks 2 and 3
   through the first such way counted upwards, modulo 4, from the way given
   by bits 1:0 of that rule's way 0 index. A walk stops after
   ``CUCKOO_DEPTH`` moves, or when every slot it reads is on its path. The
   shortest path found is taken, and a tie goes to the lowest-numbered walk.
   A path that no walk follows is not found.
5. With a path, the rules are written from the free end back. The rule of
   s(d-1) is written to sd, then the rule of s(d-2) to s(d-1), and so on, and
   the new rule is written to s0 last. Each moved rule is written to its new
   slot before its old slot is overwritten, so it is visible in at least one
   slot at every read point.
6. If no walk finds a path, the add completes with insertion failed, the
   table is unchanged and ``INSERT_FAIL`` is incremented.

``CUCKOO_DEPTH`` values of 0 act as 1 and values above 8 act as 8.

The block moves rules out of the stash on its own, in the background. A stash
move is started only while no command waits to start and no command in
progress names the rule's key. Its reads go out after those of commands, and
it starts its writes only in a cycle in which no command is ready to write
and no exact add searches for a displacement path. A
move that has made no write when a command becomes ready gives way and plans
again later, and such a move also gives up its place when a fetched command
finds no free command slot (section 13.9). A move takes a command slot only
while more slots are free than commands have been requested from the ring
(section 7.1). Once a move has made its first
write, its writes follow one another without a command write between them,
and moves write one at a time, so a command waits for at most
``CUCKOO_DEPTH`` + 2 move writes. Up to two moves run at a time. Each takes
the lowest-numbered stash entry that no other move holds and that has not been
tried since the last write that cleared a slot or a stash entry. Its rule is placed
by step 2, or else by steps 4 and 5, with the rule written to s0 last. The
stash entry is cleared by the next table write. From the slot write to that
clear the rule is held twice with one action, so a lookup sees the rule with
its action at every read point. A move that finds no free slot and no path
writes nothing, and its entry counts as tried. A stash move makes no
completion and changes no counter.

The place reported by an add (section 7.3) is therefore where the rule was
first written, and a rule reported in the stash can later sit in a way.
Delete and modify find a rule by its key wherever it is held.

6.5 Wildcard Rules
------------------

Wildcard rule *i* (0 to 63) has priority over rule *j* when *i* < *j*. A rule
holds a valid bit, a value key, a mask key and an action. A flow key matches
when (key AND mask) equals (value AND mask).

The mask is built from the command (section 7.3). The address masks have their
upper *prefix* bits set, counted from bit 127 of the 128-bit address number,
with a prefix of 0 to 128. A rule whose key has ``l3_type`` 1 (IPv4) gives
its prefixes as 0 to 32, and *n* is counted as 96 + *n*, which also compares
the mapped-form bits. The prefix limits are checked as listed in section 7.3.
The other fields are masked as a whole by the field enables listed below. A
field is compared when its bit is set and ignored when it is clear.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Bit
     - Field
   * - 0
     - ``l3_type``
   * - 1
     - ``ip_proto``
   * - 2
     - ``src_port``
   * - 3
     - ``dst_port``
   * - 4
     - ``rx_port``
   * - 5
     - ``vlan_id``


7 Commands
==========

7.1 Command Ring
----------------

Commands are 64 bytes each and sit in a ring of 2^SIZE entries in host memory
at ``CMD_BASE``. Software writes commands at its producer index and then writes
the new index to ``CMD_TAIL``, which is the doorbell. While ``CMD_CTRL.enable``
is set and ``CMD_HEAD`` differs from ``CMD_TAIL``, the block reads commands
from ``CMD_BASE`` + 64 x ``CMD_HEAD`` onward with read ID 17, in bursts that
do not cross a 4 KB boundary or the ring end. A read brings in no more
commands than the block has free command slots for (section 13.9), counting
the commands already requested, so a burst holds at most four commands and
every fetched command can start at once. Commands that do not fit wait in the
ring.
``CMD_HEAD`` advances by one, modulo the ring size, as each command beat is
received. Software may reuse an entry once ``CMD_HEAD`` has passed it. The ring
is empty when the two indices are equal, and software keeps at least one entry
free.

A command is fetched in the cycle in which its beat is accepted on the host
master R channel. Ordering (section 13) and latency (section 7.7) count from
that cycle. No command is fetched before the exact table clear after reset has
ended (section 2.3), so the clear never counts in a command's latency.

Each command gets one completion entry in the completion ring (section 7.6),
which carries the command's tag.

7.2 Command Header
------------------

A command starts with the header listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bytes
     - Field
     - Value
   * - 0
     - opcode
     - Table below.
   * - 1
     - flags
     - Written as 0, ignored.
   * - 2-3
     - reserved
     - Ignored.
   * - 4-7
     - tag
     - Returned in the completion.

The opcodes are listed below. Any other opcode completes with bad opcode. An
opcode that a build does not contain completes with unsupported.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Opcode
     - Command
     - Arguments
   * - 0x01
     - Exact add
     - Action, key.
   * - 0x02
     - Exact delete
     - Key.
   * - 0x03
     - Exact modify
     - Action, key.
   * - 0x04
     - Wildcard add
     - Action, key, prefixes, field enables, index.
   * - 0x05
     - Wildcard delete
     - Index.
   * - 0x06
     - Wildcard modify
     - Action, index.
   * - 0x10
     - Record export
     - First index, count.
   * - 0x11
     - Record export-and-reset
     - First index, count.
   * - 0x12
     - Record invalidate
     - First index, count.
   * - 0x20
     - Cache flush
     - None.
   * - 0x30
     - Fence
     - None.

7.3 Rule Commands
-----------------

Rule commands carry the bytes listed below after the header. Fields that an
opcode does not use are ignored.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bytes
     - Field
     - Value
   * - 8-15
     - action
     - Action word (section 6.1).
   * - 16-31
     - src addr
     - Source address, 16 bytes in wire order.
   * - 32-47
     - dst addr
     - Destination address, 16 bytes in wire order.
   * - 48-49
     - src port
     - Number.
   * - 50-51
     - dst port
     - Number.
   * - 52
     - ip proto
     - Number.
   * - 53
     - l3 type
     - 0 none, 1 IPv4, 2 IPv6.
   * - 54-55
     - port and VLAN
     - Bits 11:0 VLAN ID, bit 12 rx port, bits 15:13 ignored.
   * - 56
     - src prefix
     - Wildcard source prefix, 0 to 128 (0 to 32 for an IPv4 rule).
   * - 57
     - dst prefix
     - Wildcard destination prefix, 0 to 128 (0 to 32 for an IPv4 rule).
   * - 58
     - field enables
     - Wildcard field enables (section 6.5), bits 7:6 ignored.
   * - 59
     - index
     - Wildcard rule index, 0 to 63.
   * - 60-63
     - reserved
     - Ignored.

The key in bytes 16 to 55 maps onto the flow key of section 5.3. The address
bytes are taken in wire order, so byte 16 becomes bits 127:120 of ``src_addr``.

The rule commands behave as follows.

* Exact add places the rule by the steps of section 6.4. Its completion info
  gives the place in bits 3:0 (0 to 3 for a way, 4 + entry for a stash
  entry) and the number of rules moved for it in bits 11:8 (0 to 8).
* Exact delete clears the slot or stash entry that holds the key, or
  completes with not found.
* Exact modify replaces the action of the key in place, or completes with not
  found.
* Wildcard add writes the rule at the index, replacing any rule there.
* Wildcard delete clears the rule at the index, or completes with not found
  when that rule is not valid.
* Wildcard modify replaces the action of the rule at the index, or completes
  with not found when that rule is not valid.

A rule command completes with bad argument, and changes nothing, when its
action kind is invalid (add and modify), its key has an l3 type above 2
(commands that use the key), its index is above 63 (wildcard) or a prefix is
above 128, or above 32 when the l3 type is 1 (wildcard add). The completion
info is 0 except for a successful exact add.

7.4 Record Commands
-------------------

Record commands carry the bytes listed below after the header.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bytes
     - Field
     - Value
   * - 8-11
     - first
     - First record index.
   * - 12-15
     - count
     - Number of records, 1 to 2^20.
   * - 16-63
     - reserved
     - Ignored.

A count of 0, or first + count above 2^20, completes with bad argument. A build
with a smaller record range (``RECORD_COUNT``) checks against that range
instead. The command issues one record operation per record in index order
from first, at most one per cycle. Later rule commands start and complete
while the operations are issued (section 13.9). The
operations are described in section 9.5. Export and export-and-reset send an
export entry for each record that is not empty. A record that finds no export
credit is left unchanged and the command completes with ring full. The
completion info gives the number of export entries sent. Invalidate needs no
credit and its info is 0.

The completion is written once all operations of the command have passed the
record execution stage. The export entries can become visible in their rings
after the completion. Software that needs them waits until as many entries as
the info count have arrived.

7.5 Cache Flush and Fence
-------------------------

A cache flush writes back each line of the record cache that holds an update
accepted by the record path before the flush point (section 13.6), and
completes when DRAM has acknowledged those writes. The lines it writes stay
valid and become clean. ``STATUS.flush_busy`` is set while a flush runs.

A fence completes when all earlier commands have completed and the updates of
all packets that were ahead of it in the lookup stream have passed the record
arbiter (section 13.7). Commands after a fence start only when it has
completed, which can be before its completion entry is written.

7.6 Completions
---------------

A completion is a 16-byte entry in ring 16 with no payload. Its bytes are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bytes
     - Field
     - Value
   * - 0
     - type
     - 5 (completion).
   * - 1
     - status
     - Table below.
   * - 2-3
     - length
     - Always 0.
   * - 4-7
     - tag
     - Tag of the command.
   * - 8-15
     - info
     - Exact add: place in bits 3:0 and rules moved in bits 11:8 (section
       7.3). Record export commands: export entries sent. Otherwise 0.

The status values are listed below. ``COMMANDS`` counts the completions.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Value
     - Status
     - Meaning
   * - 0
     - done
     - The command was carried out.
   * - 1
     - exists
     - Exact add of a key that is already held.
   * - 2
     - not found
     - Delete or modify of a rule that is not held.
   * - 3
     - insertion failed
     - No slot, path or stash entry for an exact add.
   * - 4
     - ring full
     - At least one export found no credit.
   * - 5
     - bad argument
     - An argument is out of range (sections 7.3 and 7.4).
   * - 6
     - bad opcode
     - The opcode is not defined.
   * - 7
     - unsupported
     - The opcode is defined but not built.

7.7 Completion Latency
----------------------

The latency of a command runs from its fetch (section 7.1) to the cycle in
which the host master W channel accepts the last beat of its completion entry.
The bounds are listed below. *M* is the number of rule moves counted for the
command, and *n* is the record count of a record command.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Command
     - Bound (cycles)
     - Counted
   * - Rule command
     - 64 + 64 x *M*
     - *M* counts the moves of the command's own path (bits 11:8 of its
       completion info) and the moves of every older command it waits for
       by section 13.9: an older exact command on its key, an older wildcard
       command on its index, and, behind a fence, every rule command ahead of
       the fence.
   * - Record command
     - 64 + *n*
     - From fetch to the cycle in which the record path takes its last record
       operation, measured at the command engine's record port while the
       record path takes an operation in every cycle and no record command or
       flush is ahead of it. The completion follows once every operation has
       passed the record execution stage. While packet updates back up in
       front of the record arbiter, the operations are paced to one per 256
       cycles (section 9.5), which the bound does not cover.
   * - Fence, flush, rejected command
     - None
     - A fence completes when the commands ahead of it have completed and its
       marker has passed the record arbiter (section 7.5).

Only one wait is excluded from the bounds. While the completion ring (ring 16)
is full or disabled, the block writes no completion. Commands already fetched
take effect, and their completions wait in the order of section 13.9. Two
kinds of command wait as well. Commands behind a fence do not start, because a
fence does not complete while an earlier completion waits, and a record
command or flush does not issue while four handed-over record commands and
flushes wait for their completions. The completion of one more command, of any
kind, waits apart from the command slots. No command is fetched once four
fetched commands wait in the command slots or behind a fence. Each cycle in which software leaves the ring
full is taken off the latency of every command in progress. A command that
waits for a free command slot, for the command FIFO or for the rule-change
barrier of section 13.1 gets no allowance. A rule command behind a fence that
has record commands or flushes ahead of it also waits for those, and their
time is added to its bound.


8 Host Rings
============

8.1 Ring Layout
---------------

Rings 0 to 15 are the receive rings, ring *c* for channel *c*, and ring 16 is
the completion ring. A ring is 2^SIZE bytes (SIZE 12 to 24) of host memory at a
4 KB aligned base. Its head (written by software) and tail (written by the
block) are offsets in 16-byte units, and unit *k* is at base + 16 *k*. The ring
is empty when head equals tail. After reset both are 0, so the first entry is
written at the base.

An entry is a 16-byte header and a payload, rounded up to a multiple of 16
bytes. Entries of one ring are packed one after the other. An entry that
reaches the ring end continues at the ring base, and the write is split there.

8.2 Entry Header
----------------

An entry starts with the header listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Bytes
     - Field
     - Value
   * - 0
     - type
     - 1 whole, 2 trimmed, 3 header, 4 export, 5 completion.
   * - 1
     - flags
     - Deliveries: bit 0 rx port, bits 2:1 match source, bits 7:3 zero.
       Export: reason. Completion: status.
   * - 2-3
     - length
     - Payload length in bytes.
   * - 4-7
     - info
     - Deliveries: frame length. Export: record index. Completion: tag.
   * - 8-15
     - time
     - Deliveries: frame time stamp. Export: the time *now* of the operation
       (section 9.4). Completion: info word.

The export reasons are 0 export command, 1 export-and-reset command, 2 inactive
timeout and 3 active timeout.

8.3 Payloads
------------

The payload of each entry type is listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Type
     - Length
     - Payload
   * - 1 whole
     - frame length
     - The whole frame.
   * - 2 trimmed
     - min(trim, frame length)
     - The first bytes of the frame. Type 2 is used for all trim actions,
       even when nothing was cut.
   * - 3 header
     - 48
     - The parsed-header record (section 5.4).
   * - 4 export
     - 64
     - The record image before any reset or invalidate (section 9.1).
   * - 5 completion
     - 0
     - None.

8.4 Writes and Byte Strobes
---------------------------

Entries are written as 64-byte beats at 64-byte aligned addresses. Ring *r*
uses write ID *r*. A burst holds at most 16 beats and does not cross a 4 KB
boundary. A ring is 4 KB aligned and a multiple of 4 KB long, so a burst also
stops at the ring end. The end of one entry and the start of the next share a
beat when both are ready. A beat that an entry of a receive ring leaves partly
filled is written with partial strobes once 64 cycles pass without a further
entry of that ring. A completion is written at once unless the next completion
shares its beat.

Every byte of an entry is written once. A beat has its strobes low over every
byte outside the entries it carries. The padding bytes that round an entry up
to 16 bytes have undefined contents, and they may be written or not.

Receive entries of one ring are written in merged order. Completion entries
take priority over receive and export writes between bursts.

8.5 Tail, Space and Interrupts
------------------------------

The tail of a ring advances past an entry when the B responses for that entry
and all earlier entries of the ring have returned. It then sets
``IRQ_STATUS[r]``. The tail moves from entry boundary to entry boundary and can
pass several entries at once.

Space is reserved when an entry is accepted, before it is written. With *N* the
ring size in 16-byte units and *W* the offset after the last entry accepted, an
entry of *u* units fits when *u* is at most (HEAD - *W* - 1) mod *N*. One unit
therefore always stays unused.

A delivery that does not fit, or whose ring is disabled, is dropped and its
frame is counted in ``RING_FULL[channel]``. An export needs a credit (section
9.6). The completion ring does not drop. Completions wait while it is full or
disabled.


9 Flow Records
==============

9.1 Record Layout
-----------------

A record is 64 bytes in DRAM and in the cache. The bytes common to all
instructions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bytes
     - Field
     - Value
   * - 0
     - code
     - 0 empty, 1 NetFlow, 2 NetFlow Extended, 3 TCP flag counters, 4
       inter-arrival (instruction + 1).
   * - 1
     - channel
     - Export ring (bits 3:0, bits 7:4 zero).
   * - 2-3
     - sample count
     - Inter-arrival: packets seen, saturating at 65,535. 0 for the other
       instructions.
   * - 4-7
     - reserved
     - Zero.
   * - 8-15
     - first time
     - Time stamp of the first packet since the last reset.
   * - 16-23
     - last time
     - Time stamp of the latest packet.
   * - 24-63
     - body
     - Instruction body, tables below.

The NetFlow body is listed below. NetFlow Extended uses the same body and adds
bytes 41 to 45.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bytes
     - Field
     - Value
   * - 24-31
     - packets
     - Packet count, 64 bits, wrapping.
   * - 32-39
     - bytes
     - Sum of frame lengths (without FCS), 64 bits, wrapping.
   * - 40
     - flags
     - OR of the TCP flags of all packets.
   * - 41-45
     - first flags
     - NetFlow Extended only: TCP flags of packets 1 to 5, 0 for packets not
       yet seen. Zero for NetFlow.
   * - 46-63
     - reserved
     - Zero.

The TCP flag counter body is listed below. The counters are 32 bits and wraps.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bytes
     - Field
     - Value
   * - 24-31
     - packets
     - Packet count, 64 bits, wrapping.
   * - 32-35
     - FIN
     - Packets with flag bit 0 set.
   * - 36-39
     - SYN
     - Bit 1.
   * - 40-43
     - RST
     - Bit 2.
   * - 44-47
     - PSH
     - Bit 3.
   * - 48-51
     - ACK
     - Bit 4.
   * - 52-55
     - URG
     - Bit 5.
   * - 56-59
     - ECE
     - Bit 6.
   * - 60-63
     - CWR
     - Bit 7.

The inter-arrival body is listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bytes
     - Field
     - Value
   * - 24 + 4(k-1) to 27 + 4(k-1)
     - gap *k*
     - Nanoseconds between packets *k* and *k* + 1, for *k* = 1 to 10, 32
       bits, saturating at 2^32 - 1. 0 until packet *k* + 1 is seen.

9.2 Updates
-----------

A record update carries the instruction *I* and channel *C* of the rule, and
the frame length *L*, time stamp *T* and TCP flags *F* of the packet (0 for a
packet that is not TCP). It is applied in the steps below.

1. If the code is not *I* + 1 or the channel is not *C*, the record is first
   re-initialized: all bytes zero, code *I* + 1, channel *C*.
2. If the packet count is 0 (for inter-arrival, the sample count), first time
   becomes *T*.
3. The body is updated by the rule of the instruction, listed below. *n*
   is the packet or sample count before the update.
4. Last time becomes *T*.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Instruction
     - Body update
   * - NetFlow
     - packets + 1, bytes + *L*, flags OR *F*.
   * - NetFlow Extended
     - As NetFlow. If *n* < 5, byte 41 + *n* becomes *F*.
   * - TCP flag counters
     - packets + 1. Each counter whose flag is set in *F* is incremented.
   * - Inter-arrival
     - Sample count + 1, saturating. If 1 <= *n* <= 10, gap *n* becomes
       *T* - last time, saturated at 2^32 - 1, or 0 when *T* is below last
       time.

Updates of one record apply in the order they arrive at the record path
(section 13.4), one per cycle.

9.3 Reset and Invalidate
------------------------

A reset, done by export-and-reset and by an active timeout, sets all bytes to
zero except code and channel. The next update then sets first time again. An
invalidate sets all 64 bytes to zero, which makes the record empty. It writes
the whole line and does not read DRAM.

The contents of DRAM are unknown after power-up, so software invalidates the
records it will use before it adds rules that point to them. A record whose
code is above 4 is treated as empty by exports and timeout checks, and an
update re-initializes it.

9.4 Timeouts
------------

When ``SCAN_CTRL.enable`` is set, the timeout scan checks the records
``SCAN_FIRST`` to ``SCAN_FIRST`` + ``SCAN_COUNT`` - 1, modulo 2^20
(``RECORD_COUNT`` in a smaller build), in index order, and then starts the
next pass at ``SCAN_FIRST``. It issues a check every ``SCAN_INTERVAL`` cycles
(0 acts as 1), and a check that waits for its entry reservation (section 9.6)
or at the record path delays the ones after it. Record command operations go
ahead of timeout checks at the record arbiter, so a record command delays the
scan while it issues. A check that has waited 32 cycles there goes ahead of
packet updates and of any command operation that has waited less. The walk
restarts at ``SCAN_FIRST`` when the scan is enabled and when a commit changes
``SCAN_FIRST`` or ``SCAN_COUNT``. A ``SCAN_COUNT`` of 0 issues no check. In a
smaller build the info field of a timeout export gives the scan index modulo
2^20.

A timeout check on a record that is not empty compares *now*, the value of
``ptp_time`` when the check reaches the record execution stage, with the
record's times, as listed below. A difference that would be negative counts as
0, and a timeout of 0 disables its check. The inactive check is made first.

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Check
     - Condition
     - Result
   * - inactive
     - *now* - last time > ``INACTIVE_TIMEOUT``
     - Export with reason 2, then invalidate.
   * - active
     - *now* - first time > ``ACTIVE_TIMEOUT``
     - Export with reason 3, then reset.

A timeout check leaves a record unchanged, and exports nothing, when the
record has counted no packet since its last reset. This is the case when the
packet count (bytes 24-31) is 0, or for inter-arrival the sample count (bytes
2-3). A reset keeps the code and sets both times to 0, so without this rule
every later pass would export the zero body again. A record reset by an active
timeout or by export-and-reset is therefore exported once, and it is checked
normally again after its next update.

A check that needs an export and finds no credit leaves the record unchanged
and increments ``EXPORT_RETRY``. The record is checked again on the next pass.

9.5 Record Operations
---------------------

Record operations come from packets, commands and the timeout scan, and all of
them take their place in the record's order. Their effects are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Operation
     - Effect
   * - Update
     - Section 9.2.
   * - Export
     - Export entry with reason 0. The record is unchanged.
   * - Export-and-reset
     - Export entry with reason 1, then reset.
   * - Invalidate
     - All zero. No export, no DRAM read.
   * - Timeout check
     - Section 9.4.

Exports and timeout checks of an empty record do nothing, and so do timeout
checks of a record that has counted no packet since its last reset (section
9.4).

A record command issues its operations at most one per cycle. Packet updates
go ahead of them at the record arbiter, and command operations are taken only
while at least four of the 64 miss trackers are free. When an operation of a
range has waited 32 cycles at the arbiter while packet updates were offered
beside it, the range issues one operation per 256 cycles for the next 256
cycles, so that packet updates keep the trackers they need. A wait with no
packet update beside it, such as a wait for trackers held by the range's own
misses or for an entry queue reservation (section 9.6), does not slow the
range. Without packet traffic a range of records that all miss therefore runs
at the rate that 60 miss trackers allow, each held for one DRAM read.

Every record operation reaches the record execution stage within a bounded
time after the record arbiter takes it, while DRAM takes every request at once
and answers within *D* cycles. At the full size the bound is 2,298,372 cycles
(4.0 ms) for *D* = 115, and it grows by 20 cycles for each further cycle of
*D*. A command's completion, an export and a timeout check are late by at most
that bound behind the record arbiter, whatever the packet traffic. An
operation that hits without being parked waits at most 36 cycles, and a miss
that is not parked at most 114,871 cycles for *D* = 115. The long waits need
chains joined faster than packets arrive or misses parked for the ways of a
full set (section 13.12).

9.6 Export Credits
------------------

An export entry is 80 bytes (five units) in the ring given by the record's
channel. It needs two things: a place in the block's entry queue, which is
reserved before the operation enters the record path, and space in its ring,
which is claimed when the record has been read and its channel is known.

Accepted entries of all receive rings pass one entry queue of 128 entries on
their way to the host. Each export, export-and-reset and timeout check reserves
one entry of this queue at its issue point, as listed below. An issuer that
finds no free entry waits there, before the record arbiter, so the operation
has no place in its record's order until it is issued. Deliveries are accepted
only while more than four entries are neither queued nor reserved, so that
deliveries alone cannot hold the issuers back.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Operation
     - Reserved by
     - Reservation ends
   * - Export, export-and-reset
     - Record command issue, one per record.
     - Entry sent, or returned.
   * - Timeout check
     - Timeout scan, before the check is issued.
     - Entry sent, or returned.
   * - Update, invalidate
     - None.
     - None.

The ring credit is decided in the cycle of the claim. It is granted when the
ring is enabled and the entry fits in the ring by the rule of section 8.5.
With a credit, the export entry takes the reserved queue entry, the entry is
sent and the record is changed as the operation asks. Without one, the ring is
full or disabled, the record is left unchanged so that no exported data is
lost, and the reservation is returned. An operation that exports nothing, on
an empty record or as a timeout check that is not due, also returns its
reservation. A claim is never refused or held for queue space. When a claim
and a delivery to the same ring are decided in the same cycle, the delivery is
decided first and the claim sees the space it leaves. ``EXPORTS`` counts export
entries sent.

The record path therefore never waits for ring or queue space. A host that is
slow to take ring writes slows the issue of exports and timeout checks to its
write rate, and packet updates keep theirs.

Export entries of one record appear in that record's order. The order between
export entries of different records, and between export and receive entries of
one ring, is free.


10 DRAM Interface
=================

Record *i* is one 64-byte beat at ``DRAM_BASE`` + *i* x 64. A fill is a
single-beat read with the ID of the miss tracker (0 to 63) and a write-back a
single-beat write with ID 64 plus the write-back buffer slot (64 to 127).
Responses to different IDs may return in any order.

At most one transaction per record is outstanding at any time. A miss on a
record whose write-back is still waiting for its B response takes the record
from the write-back buffer or waits, and does not read DRAM first.

An error response (SLVERR or DECERR) is counted in ``DRAM_ERROR`` (section
11.7) and latched in ``ERR_STATUS`` (bit 0 for a read, bit 1 for a write).
Otherwise the transfer completes normally. Read data is used as returned, and a
write is taken as done.

``DRAM_BASE`` must be 64-byte aligned. It is changed only while no record is
cached, which is after a reset and before the first record operation.


11 Registers
============

11.1 Access
-----------

Registers are 32 bits wide at 4-byte aligned offsets. Reads of offsets that are
not listed return 0 and writes to them are ignored. Writes to read-only
registers are ignored, and a read of a write-only register returns 0. Bits
outside the listed fields read as 0 and ignore writes. All responses are OKAY.
The slave handles reads and writes independently, and the order between a read
and a write accepted in the same cycle is free.

The access types are RO (read only), RW (read and write), W1C (write 1 to
clear) and WO (write only).

11.2 Global Registers
---------------------

The global registers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4E464D55
     - Block identifier.
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
     - Version 1.0.
   * - 0x0008
     - ``STATUS``
     - RO
     - 0
     - Bit 0 ready, bit 1 commit pending, bit 2 flush busy.
   * - 0x000C
     - ``COMMIT``
     - WO
     - 0
     - Bit 0: writing 1 commits the settings (section 11.4). Writing 0 has
       no effect.
   * - 0x0010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Bits 16:0, one per ring (section 11.8).
   * - 0x0014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Bits 16:0.
   * - 0x0018
     - ``ERR_STATUS``
     - W1C
     - 0
     - Bit 0 DRAM read error, 1 DRAM write error, 2 host write error, 3 host
       read error.
   * - 0x001C
     - ``ERR_ENABLE``
     - RW
     - 0
     - Bits 3:0. An enabled error sets ``IRQ_STATUS`` bit 16.

11.3 Settings
-------------

Settings are written to shadow registers at 0x0100 to 0x013F. The settings in
force, as of the last completed commit, are read at the same offset plus 0x0100
(0x0200 to 0x023F, RO). The shadow registers are listed below, and the in-force
copy has the same reset values.

.. list-table::
   :header-rows: 1
   :widths: 10 24 8 12 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0100
     - ``MAX_FRAME``
     - RW
     - 1518
     - Bits 13:0, largest accepted frame length in bytes.
   * - 0x0104
     - ``KEY_CTRL``
     - RW
     - 0
     - Bit 0 zero ``rx_port`` in the key, bit 1 zero ``vlan_id``.
   * - 0x0108
     - ``DEFAULT_ACTION_LO``
     - RW
     - 0x00000004
     - Action word bits 31:0 (drop).
   * - 0x010C
     - ``DEFAULT_ACTION_HI``
     - RW
     - 0
     - Action word bits 63:32.
   * - 0x0110
     - ``CUCKOO_DEPTH``
     - RW
     - 8
     - Bits 3:0, displacement depth (section 6.4).
   * - 0x0114
     - ``DRAM_BASE_LO``
     - RW
     - 0
     - Bits 31:6, record base bits 31:6. Bits 5:0 are 0.
   * - 0x0118
     - ``DRAM_BASE_HI``
     - RW
     - 0
     - Record base bits 63:32.
   * - 0x0120
     - ``SCAN_FIRST``
     - RW
     - 0
     - Bits 19:0, first record of the scan.
   * - 0x0124
     - ``SCAN_COUNT``
     - RW
     - 0
     - Bits 20:0, records per pass.
   * - 0x0128
     - ``SCAN_INTERVAL``
     - RW
     - 64
     - Bits 15:0, cycles between timeout checks.
   * - 0x012C
     - ``SCAN_CTRL``
     - RW
     - 0
     - Bit 0 enable.
   * - 0x0130
     - ``INACTIVE_TIMEOUT_LO``
     - RW
     - 0
     - Inactive timeout in ns, bits 31:0. 0 disables.
   * - 0x0134
     - ``INACTIVE_TIMEOUT_HI``
     - RW
     - 0
     - Bits 63:32.
   * - 0x0138
     - ``ACTIVE_TIMEOUT_LO``
     - RW
     - 0
     - Active timeout in ns, bits 31:0. 0 disables.
   * - 0x013C
     - ``ACTIVE_TIMEOUT_HI``
     - RW
     - 0
     - Bits 63:32.

The shadow ``CUCKOO_DEPTH`` reads back the value written. The in-force copy
shows the depth in use, after the clamp of section 6.4.

11.4 Settings Commit
--------------------

A write of 1 to ``COMMIT`` takes a copy of the shadow registers, sets
``STATUS.commit_pending`` and has the merge insert a commit marker into the
merged order. The marker passes the pipeline like a packet, and each unit
switches its packet settings when the marker passes the stage that uses them.
``KEY_CTRL`` switches at the parser and ``DEFAULT_ACTION`` at the action
dispatch, so a packet ahead of the marker is handled under the old values and a
packet behind it under the new ones. ``MAX_FRAME`` switches at the merge for
frames that start afterwards (section 4.2). The other settings take effect when
the marker is inserted. When the marker leaves the action dispatch,
``STATUS.commit_pending`` clears, ``COMMITS`` is incremented and the in-force
copy shows the new values.

A ``COMMIT`` write that arrives while a commit is pending gets its write
response at once and is carried out when the pending commit completes. Its copy
of the shadow registers is taken then, so it includes shadow writes made in
between. Several such writes during one pending commit give one further commit.

11.5 Command Ring Registers
---------------------------

The command ring registers are listed below. ``CMD_BASE``, ``CMD_SIZE`` and the
indices are changed only while ``CMD_CTRL.enable`` is clear.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 10 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0400
     - ``CMD_BASE_LO``
     - RW
     - 0
     - Bits 31:6, ring base bits 31:6. Bits 5:0 are 0.
   * - 0x0404
     - ``CMD_BASE_HI``
     - RW
     - 0
     - Ring base bits 63:32.
   * - 0x0408
     - ``CMD_SIZE``
     - RW
     - 0
     - Bits 4:0, log2 of the number of entries, 4 to 16.
   * - 0x040C
     - ``CMD_HEAD``
     - RO
     - 0
     - Bits 15:0, index of the next command to fetch.
   * - 0x0410
     - ``CMD_TAIL``
     - RW
     - 0
     - Bits 15:0, software producer index. A write is the doorbell.
   * - 0x0414
     - ``CMD_CTRL``
     - RW
     - 0
     - Bit 0 enable.

A clear of ``CMD_CTRL.enable`` stops new command reads from the second cycle
after its write response is first presented (``BVALID``). A read already
presented is still accepted, and its commands are carried out and completed.

11.6 Ring Registers
-------------------

Ring *r* (0 to 16) has six registers at 0x0800 + 0x20 x *r*, listed below.
``BASE`` and ``SIZE`` are changed only while the ring is disabled.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 10 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - ``BASE_LO``
     - RW
     - 0
     - Bits 31:12, ring base bits 31:12. Bits 11:0 are 0.
   * - +0x04
     - ``BASE_HI``
     - RW
     - 0
     - Ring base bits 63:32.
   * - +0x08
     - ``SIZE``
     - RW
     - 0
     - Bits 4:0, log2 of the ring size in bytes, 12 to 24.
   * - +0x0C
     - ``HEAD``
     - RW
     - 0
     - Bits 19:0, software consumer offset in 16-byte units.
   * - +0x10
     - ``TAIL``
     - RO
     - 0
     - Bits 19:0, offset after the last entry written, in 16-byte units.
   * - +0x14
     - ``CTRL``
     - RW
     - 0
     - Bit 0 enable.

Values of ``SIZE`` and ``CMD_SIZE`` outside their ranges are reserved, and
software programs a legal value before it enables the ring. The tail of a
receive or completion ring only moves forward over entries written, whether the
ring is enabled or not, and a ``HEAD`` write never moves it. A ring that is
disabled and enabled again keeps its entries, and its next entry follows the
last one written. A write to ``BASE_LO``, ``BASE_HI`` or ``SIZE`` marks the ring
for restart. A marked ring counts as disabled for deliveries, export credits
and completions (sections 8.5, 9.6 and 12) until the first cycle in which it is
enabled and has no entry in flight. In that cycle its tail and write offset are
set to ``HEAD`` and the mark is cleared, without an interrupt. The ring takes
entries from the next cycle on, one cycle later than section 13.13 gives for an
enable, and its first entry goes to the offset that ``HEAD`` gives. An entry
is in flight from its acceptance, or from the grant of its export credit, until
the tail has passed it. Entries still in flight at a ``BASE`` or ``SIZE``
write are written with the values they were decided under, and the new values
take effect at the restart. After a ``SIZE`` write that changes the size, the
restart also comes no earlier than three cycles after the first cycle, from
the write on, in which the ring has no entry in flight.

While the command ring is disabled and no command read is outstanding,
``CMD_HEAD`` returns to 0, so the ring restarts at its base when it is enabled
again.

11.7 Counters
-------------

The 64 counters are 64 bits wide, read only and cleared by reset. Counter *i*
is read at 0x1000 + 8 x *i* (bits 31:0) and 0x1004 + 8 x *i* (bits 63:32). A
read of the low word latches the high word of the same counter into one holding
register shared by all counters. A read of a high word returns that holding
register when the last low-word read was of the same counter, and the current
high word otherwise. Software therefore reads the low word and then the high
word of one counter with no other counter read in between. The counter indices
are listed below. Per-port counters use index base + port and per-channel
counters base + channel.

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - Index
     - Counter
     - Counts
   * - 0-1
     - ``RX_FRAMES``
     - Frames whose last beat was accepted.
   * - 2-3
     - ``ERR_MAC``
     - Frames dropped for a MAC error.
   * - 4-5
     - ``ERR_RUNT``
     - Frames dropped as runts.
   * - 6-7
     - ``ERR_OVERSIZE``
     - Frames dropped as oversize.
   * - 8-9
     - ``ERR_KEEP``
     - Frames dropped for malformed keep.
   * - 10-11
     - ``ERR_RESET_CUT``
     - Frame tails discarded after a reset.
   * - 12-13
     - ``OVERLOAD_NO_CELL``
     - Frames dropped for want of a buffer cell.
   * - 14-15
     - ``OVERLOAD_FIFO``
     - Frames dropped at a full descriptor queue.
   * - 16-31
     - ``DELIVERED``
     - Frames delivered to ring 0 to 15.
   * - 32-47
     - ``RING_FULL``
     - Deliveries dropped at ring 0 to 15.
   * - 48
     - ``AGGREGATED``
     - Frames that updated a record.
   * - 49
     - ``RULE_DROP``
     - Frames dropped by their action.
   * - 50
     - ``EXACT_HIT``
     - Frames classified by an exact rule.
   * - 51
     - ``WILD_HIT``
     - Frames classified by a wildcard rule.
   * - 52
     - ``DEFAULT_HIT``
     - Frames classified by the default action.
   * - 53
     - ``EXPORTS``
     - Export entries sent.
   * - 54
     - ``EXPORT_RETRY``
     - Timeout checks left for the next pass for want of a credit.
   * - 55
     - ``INSERT_FAIL``
     - Exact adds that completed with insertion failed.
   * - 56
     - ``COMMANDS``
     - Completions written.
   * - 57
     - ``DRAM_ERROR``
     - Cycles with a DRAM error response.
   * - 58
     - ``HOST_ERROR``
     - Cycles with a host error response.
   * - 59
     - ``COMMITS``
     - Settings commits completed.
   * - 60
     - ``CACHE_HIT``
     - Record operations that found their line in the cache.
   * - 61
     - ``CACHE_MISS``
     - Record operations that missed or joined a miss.
   * - 62
     - ``WRITEBACKS``
     - DRAM writes issued.
   * - 63
     - reserved
     - Reads 0.

``DRAM_ERROR`` and ``HOST_ERROR`` count the cycles in which at least one
response of their master (an R beat or a B response) carries SLVERR or DECERR.
``CACHE_HIT``, ``CACHE_MISS`` and ``WRITEBACKS`` depend on the cache state and
serve performance monitoring.

11.8 Interrupts and Errors
--------------------------

``IRQ_STATUS[r]`` is set when the tail of ring *r* advances. ``ERR_STATUS``
bits are set by error responses: bit 0 DRAM R, bit 1 DRAM B, bit 2 host B and
bit 3 host R. A set and a clear of one bit in the same cycle leave it set.

The error status reaches bit 16 without being stored there. While
``ERR_STATUS & ERR_ENABLE`` is not zero, ``IRQ_STATUS`` bit 16 reads as 1 and
``irq[16]`` is high, whatever ``IRQ_ENABLE[16]``. This part of bit 16 is
cleared by clearing the error bits, and a write to ``IRQ_STATUS`` clears only
the completion-ring part.

A host write error is otherwise ignored and the entry counts as written. A
command whose beat arrives with a host read error is not carried out and
completes with bad argument, and its completion carries bytes 4 to 7 of the
beat as returned.


12 Fates
========

Each frame whose last beat is accepted is counted once in ``RX_FRAMES`` and
once in exactly one fate. The fates are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Fate
     - Counter
     - Counted when
   * - Error
     - ``ERR_*[port]``
     - The last beat fails a check (section 4.2).
   * - Overload
     - ``OVERLOAD_NO_CELL[port]``, ``OVERLOAD_FIFO[port]``
     - The frame is dropped at its last beat (section 4.3).
   * - Dropped by rule
     - ``RULE_DROP``
     - The action is drop.
   * - Aggregated
     - ``AGGREGATED``
     - The action is record.
   * - Delivered
     - ``DELIVERED[channel]``
     - The delivery is accepted into its ring.
   * - Ring full
     - ``RING_FULL[channel]``
     - The delivery does not fit or its ring is disabled.

When no frame is in flight, the counters satisfy the two identities below.

* ``RX_FRAMES[0]`` + ``RX_FRAMES[1]`` equals the sum of all error and
  overload counters of both ports, ``RULE_DROP``, ``AGGREGATED`` and all
  ``DELIVERED`` and ``RING_FULL`` counters.
* ``EXACT_HIT`` + ``WILD_HIT`` + ``DEFAULT_HIT`` equals ``RULE_DROP`` +
  ``AGGREGATED`` plus all ``DELIVERED`` and ``RING_FULL`` counters.

During traffic the left side of the first identity can exceed the right side by
the frames in flight, and never falls below it.


13 Ordering and Concurrency
===========================

This section gives the outcome wherever two requests can meet on one address or
resource. Where the order is free, the section says so.

13.1 Rule Change and Packets in Flight
--------------------------------------

A table write takes effect at one point in the merged order, its place in the
lookup stream (section 6.3). A packet whose last beat was accepted before or
in the cycle in which the command was fetched (section 7.1) is classified
without the change. A packet whose first beat is accepted after the
completion ring's tail has passed the command's completion is classified with
it. Between those points either outcome is allowed, but once a packet sees
the change, all later packets of the merged order see it. Packets of one port
keep their order, so this can be checked port by port.

The block holds every table write of a command until all frames whose last
beat was accepted in or before its fetch cycle have been looked up. This
holds however many descriptors wait in the receive queues, so under overload
backlog the wait adds to the command's latency rather than letting the change
pass those frames.

13.2 Displacement and Two Ports
-------------------------------

A displacement can move a rule whose flow has packets arriving on both ports in
one cycle. The merge places the two packets at different positions, so they
pass the read point in different cycles. The moved rule is visible in at least
one slot at each of them with an unchanged action, so both hit with that
action.

13.3 Rule Deleted with a Miss Outstanding
-----------------------------------------

An update that passed the read point before a delete applies to its record,
even when it is still waiting for a DRAM fill when the delete completes.
Packets after the delete's read point no longer match the rule. Deleting a rule
does not change its record, which software exports or invalidates by command.

13.4 Export-and-Reset and Chained Updates
-----------------------------------------

The order of one record is the order in which its operations arrive at the
record arbiter. Updates that arrived before an export-and-reset, including
those waiting in a miss tracker's chain, are in the exported image. Updates
that arrived after it are applied to the reset record. The same holds for
export, invalidate and timeout checks. The order between operations on
different records is free.

13.5 Back-to-Back Updates
-------------------------

Updates of one record can arrive on consecutive cycles. Each sees the result of
all earlier ones, whether the line was a hit, a fill or a line held while a
chain was replayed.

13.6 Flush under Traffic
------------------------

The flush point is the cycle in which the flush request is taken by the record
path. The flush covers every update accepted by the record arbiter before that
point, including updates waiting for a DRAM fill. Its completion waits for the
B responses of all write-backs that carry such an update, including evictions
already on their way to DRAM at the flush point. Updates accepted after the
flush point may or may not be written back by it.

13.7 Fence
----------

A fence marker enters the lookup stream behind all table writes of earlier
commands and follows the packets into the record path. The fence completes when
all earlier commands have completed and the marker has passed the record
arbiter. After it completes, each packet behind the marker is classified with
the earlier rule changes, and the update of each packet ahead of it is ordered
before any record operation of a later command. For example, a delete, a fence
and an export-and-reset of the rule's record export every packet that matched
the rule. A fence does not wait for receive entries to be written.

13.8 Ring Full and Export Races
-------------------------------

A delivery that does not fit in its ring is dropped and counted. The completion
ring never drops. A timeout export that meets a full ring during an export
burst finds no credit, leaves its record unchanged, is counted in
``EXPORT_RETRY`` and is retried on the next pass. A command export that finds
no credit leaves its record unchanged and completes with ring full. Whether a
delivery or an export takes the last space of a ring is free.

A full entry queue never refuses an export. While the host is slow to take
ring writes, the timeout scan and the record commands wait at their issue
points for queue entries (section 9.6), so a long export costs time and never
packet updates or dropped frames.

13.9 Command Order
------------------

Commands are started in ring order. Up to four commands hold a command slot at
a time, and a record command or flush gives up its slot when it is handed to
record issue. Up to four handed-over record commands and flushes wait or issue
beside the four slots. Rule commands that name different rules can take effect and complete in any
order, so a command that needs a long displacement path does not hold back the
commands behind it. The orders listed below are kept.

* Two exact commands on the same key, or two wildcard commands on the same
  index, take effect and complete in ring order. A stash move (section 6.4)
  of the key never holds back such a command. A command that takes effect
  after a move's first write finds the rule where the move put it. A command
  that completes with bad argument, bad opcode or unsupported names no rule
  and is not ordered.
* An exact add's outcome (exists, its place, its path or insertion failed) is
  that of section 6.4 applied to the table as it stands when the add takes
  effect, after every rule command that took effect before it. A path is the
  one that the walks of section 6.4 find on that table.
* Rule commands complete in the order in which they take effect. When a
  completion is written, every rule command that completed before it has taken
  effect as well.
* Record commands and flushes issue one at a time, and they issue and write
  their completions in ring order among themselves. Two record commands on
  one record therefore apply in ring order, and a flush covers the
  operations of every record command ahead of it. Between a record command
  and a rule command the completion order is free.
* A fence starts once every earlier rule command has made its last table
  write, every earlier record command and flush has been handed to record
  issue, and every packet whose last beat was accepted before the fence was
  fetched has passed the lookup read point. It completes after every earlier command has completed and its marker has
  passed the record arbiter. Commands after a fence start after the fence
  completes.
* Every packet whose last beat was accepted before a fence was fetched is
  ahead of the fence marker, and every packet whose first beat is accepted
  after the completion ring's tail has passed the fence's completion is
  behind it.
* No order is kept between a record command and packets that have not passed
  the record arbiter. The update of a packet is ordered before the
  operations of a record command only when a fence lies between them, that
  is, when the packet's last beat was accepted before the fetch of a fence
  that is ahead of the record command in the ring.

No stash move starts while a fence is in progress. A move started before a
fence makes all its writes ahead of the fence marker.

Between commands on different rules, and between a rule command and a record
command or flush, the order is free. A packet can see the change of a younger
rule command before that of an older one that has not completed yet. Software
that needs an order there waits for the completion of the first command or
places a fence between them. A record command does not hold back later rule
commands while it waits for record issue or issues its operations, and they
complete meanwhile.

13.10 Reset
-----------

A reset in the middle of a frame loses the frame. The rest of the frame is
discarded and counted as a reset cut (section 4.4), unless its last beat is
among the beats taken before ``tready`` falls (section 2.2), in which case the
frame is abandoned without a count. Frames in the buffer and
the pipeline are lost without a count, because the counters are cleared.

A reset in the middle of a command loses the command and its completion. The
rule table is empty after the reset, so a half-done displacement leaves nothing
behind. A record command stops at the reset, and its records keep the values
they last had in DRAM.

A reset in the middle of an export loses the export entries whose tail had not
advanced, and the dirty lines of the cache, including records reset by an
export-and-reset that were not yet written back. Software that needs the
records after a reset flushes first, or invalidates and rebuilds them.

13.11 Settings Commit
---------------------

A commit takes effect for packets at its marker in the merged order (section
11.4). Each packet is handled under one version of the settings.

13.12 Miss on a Stalled Set
---------------------------

A miss can find every way of its set in use, held by a miss tracker, by an
operation between tag check and data write, or by a flushed line whose B
response has not returned. A miss can also meet the write-back of its own
record before the B response. Such a miss is parked beside the tag stage, and
operations on other sets pass it. Every later operation on a parked record,
and every later miss of a set with a parked operation, is parked behind it.
Hits and chain joins on other records of the set are not held, until a miss
of the set has been retried twice and found no way. From then on every new
operation on the set is parked behind it until it has taken its way, so that
hits on other records cannot keep the set full for ever. The parked
operations of one set are retried in arrival order, so the order of each
record (section 13.4) is kept. A parked operation is counted in ``CACHE_HIT``
or ``CACHE_MISS`` once, when it leaves the park.

The park holds 16 operations (8 in a build with fewer than 16 miss trackers).
The record arbiter accepts a new operation only while more than 5 entries are
free, so misses that pile up behind stalled sets hold back all record
operations, as a full tracker table does. The flush point (section 13.6)
covers parked operations like any other accepted operation.

13.13 Registers
---------------

A ``HEAD`` write and a tail update of one ring in the same cycle are both
taken, and the space check uses either head value. A W1C clear and a set of the
same ``IRQ_STATUS`` or ``ERR_STATUS`` bit in one cycle leave the bit set. A
counter read returns the value after or before an increment in the same cycle,
and the order is free.

A change of a ring's ``CTRL.enable`` applies to the deliveries, export credits
and completions of that ring that are decided from the cycle after the write
response is first presented (``BVALID``). One decided in the cycle of the write
response still sees the old value.