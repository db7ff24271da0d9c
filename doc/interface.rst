=====================================
Inverness-FCE interface specification
=====================================

1. Overview
===========

Inverness-FCE classifies received Ethernet frames against exact and ternary
rule tables, applies the winning rule's action and header rewrite, keeps
per-rule counters and idle timers, and reports misses to the host. Rules are
installed by commands written over AXI4-Lite.

1.1 Variants
------------

Two top levels are built from the same units.

``inv_fce_nic``
  Two receive ports (rx0, rx1) from the MACs, one transmit port per receive
  port toward receive DMA, an exception stream toward the host, AXI4-Lite
  control and an interrupt. Every frame is parsed into a key, classified,
  edited and delivered or dropped.

``inv_fce_lookup``
  A key and metadata in, a result out, up to one per cycle, with the same
  tables, counters, aging and control but no parser, editor or packet path.

1.2 Parameters
--------------

Both tops take the parameters below. Every other size follows from them.

=================  =============================  =======
Parameter          Range                          Default
=================  =============================  =======
NUM_BANKS          2 to 8                         4
BANK_ENTRIES       1,024 to 16,384, power of two  8,192
TCAM_ENTRIES       64 to 2,048, power of two      512
TCAM_SLICE_BITS    8 or 4                         8
=================  =============================  =======

Each bank is an exact table with its own mask profile, so NUM_BANKS is also
the number of profiles. Rules are named by a rule ID chosen by the host in
the range 0 to RULE_IDS - 1, where RULE_IDS = NUM_BANKS x BANK_ENTRIES +
TCAM_ENTRIES (33,280 at the default point). A bank holds BANK_ENTRIES
entries in two half tables (A and B) of BANK_ENTRIES / 8 buckets of 4 ways,
plus a stash of 8 entries. TCAM_SLICE_BITS changes area and timing only,
and the host sees it only in the CONFIG register (section 8.3).

1.3 Clock and reset
-------------------

The block has one clock, ``clk_i`` (450 MHz target), and one active-low
reset, ``rst_ni``. The reset is asserted asynchronously and released
synchronously inside the block through a two-stage synchronizer. Section 13
gives what the reset does.

2. Ports
========

2.1 inv_fce_nic
---------------

The nic variant has the ports below. ``N`` is 0 or 1 and every rx and tx
port exists twice.

=========================  ===  =====  ==========================================
Port                       Dir  Width  Description
=========================  ===  =====  ==========================================
clk_i                      in   1      clock
rst_ni                     in   1      reset, active low
s_axis_rxN_tvalid_i        in   1      beat valid (no tready, never stalled)
s_axis_rxN_tdata_i         in   512    frame data
s_axis_rxN_tkeep_i         in   64     byte enables
s_axis_rxN_tlast_i         in   1      last beat of a frame
s_axis_rxN_tuser_i         in   1      MAC error, sampled with tlast only
m_axis_txN_tvalid_o        out  1      beat valid
m_axis_txN_tready_i        in   1      sink ready
m_axis_txN_tdata_o         out  512    edited frame data
m_axis_txN_tkeep_o         out  64     byte enables
m_axis_txN_tlast_o         out  1      last beat of a frame
m_axis_txN_tdest_o         out  8      output queue
m_axis_txN_tuser_o         out  19     [18] hit, [17:0] rule ID
m_axis_exc_tvalid_o        out  1      exception record beat valid
m_axis_exc_tready_i        in   1      sink ready
m_axis_exc_tdata_o         out  512    record data
m_axis_exc_tkeep_o         out  64     byte enables
m_axis_exc_tlast_o         out  1      last beat of a record
s_axil_*                   n/a  n/a    AXI4-Lite slave, 12-bit address, 32-bit data
irq_o                      out  1      interrupt, level, active high
=========================  ===  =====  ==========================================

The AXI4-Lite slave has the full set of AXI4-Lite signals (``awvalid``,
``awready``, ``awaddr``, ``awprot``, ``wvalid``, ``wready``, ``wdata``,
``wstrb``, ``bvalid``, ``bready``, ``bresp``, ``arvalid``, ``arready``,
``araddr``, ``arprot``, ``rvalid``, ``rready``, ``rdata``, ``rresp``), each
named ``s_axil_<signal>_i`` or ``s_axil_<signal>_o`` by direction.

2.2 inv_fce_lookup
------------------

The lookup variant has the ports below, with the same clock, reset,
AXI4-Lite slave and interrupt as the nic.

=================  ===  =====  ===============================================
Port               Dir  Width  Description
=================  ===  =====  ===============================================
key_valid_i        in   1      key offered
key_ready_o        out  1      key accepted when both are high
key_i              in   512    key, layout of section 3.1
key_meta_i         in   32     user metadata, returned with the result
key_len_i          in   14     byte count added to the rule's byte counter
res_valid_o        out  1      result valid, no backpressure
res_hit_o          out  1      a rule matched
res_rule_id_o      out  18     winning rule ID, 0 on a miss
res_prio_o         out  16     winning priority, 0 on a miss
res_action_o       out  234    action of the rule (section 5.1), 0 on a miss
res_meta_o         out  32     key_meta_i of the key
=================  ===  =====  ===============================================

2.3 Stream rules
----------------

Every AXI4-Stream port of the nic carries frames as they appear on the wire
after the preamble and without the FCS. Byte 0 of a frame is
``tdata[7:0]`` of its first beat, byte 1 is ``tdata[15:8]``, and so on.
``tkeep`` is contiguous from bit 0, all ones on every beat but the last,
and has at least one bit set. Beats of one frame may be separated by idle
cycles. A frame's length is its number of stream bytes, so a minimum
Ethernet frame (64 bytes with FCS) is 60 bytes long here.

The rx ports have no ready and are never stalled. Input that breaks these
rules is not checked and its handling is not specified. The tx and exc
ports follow the AXI4-Stream handshake, so a beat is held until it is
accepted. On tx, ``tdest`` and ``tuser`` are constant over all beats of a
frame. ``tdest`` is the output queue and ``tuser`` is {hit, rule ID} of the
frame's classification, {0, 0} for a miss.

A 100 Gb/s MAC hands a beat over once its bytes have come off the wire, so
rx beats are paced by the wire time, 0.036 cycles per byte at 450 MHz. The
input of an rx port is within line rate when every frame meets the two
rules below. In them ``t_i`` is the cycle in which the first beat of frame
i is valid and ``L_i`` is its length.

1. Beat k of frame i (k = 0 for the first beat) is valid no later than
   cycle t_i + ceil((B_k - 64) x 0.036), where B_k = min(64 x (k + 1), L_i)
   is the number of bytes of the frame up to the end of that beat, or in
   the cycle after beat k - 1 when that is later. A full beat k thus comes
   by t_i + ceil(2.304 x k), that is by t_i + 3, 5, 7, 10 and 12 for k = 1
   to 5, and the one-byte last beat of a 65-byte frame by t_i + 1. Beats
   may come earlier, back to back included.
2. For any two frames i < j of the port, t_j - t_i is at least
   floor(0.036 x S), where S is the sum of L_m + 24 over the frames m = i
   to j - 1. The 24 bytes are the FCS, the preamble and the inter-frame
   gap. A generator meets this rule when it keeps a real start time s_i
   with s_(i+1) >= s_i + (L_i + 24) x 0.036 and places every first beat at
   floor(s_i).

Consecutive 60-byte frames are thus 3 cycles apart, with a fourth cycle
about every 42 frames. Every frame must meet rule 1. A beat later than
rule 1 allows breaks the stream rules, and the frame's key is then not
specified. Input beyond line rate, for example a one-beat frame on every
cycle, is legal. Section 6 gives its outcome.

3. Key
======

3.1 Key layout
--------------

Every frame is classified by a 512-bit key. It holds the OpenFlow 1.0
field list with 128-bit addresses, the IPv6 flow label and the VNI of a
tunnel. The fields are packed from bit 511 down in the order below.
Multi-byte fields are in network byte order, the first byte on the wire
being the most significant.

=======  ================  =======  ==============================================
Number   Field             Bits     Content
=======  ================  =======  ==============================================
0        in_port           511:496  receive port, 0 or 1
13       tun_vni           495:472  VNI of the innermost tunnel header, 0 when none
1        eth_src           471:424  source MAC address (bytes 6 to 11)
2        eth_dst           423:376  destination MAC address (bytes 0 to 5)
3        eth_type          375:360  EtherType after all VLAN tags
4        vlan_id           359:348  VID of the outer tag, 0 when untagged
5        vlan_pcp          347:345  PCP of the outer tag, 0 when untagged
6        ip_src            344:217  IPv6 source address, or the IPv4 source
                                    address in IPv4-mapped form
7        ip_dst            216:89   IPv6 destination address, or the IPv4
                                    destination address in IPv4-mapped form
8        ip_proto          88:81    IPv4 protocol or IPv6 upper-layer protocol
9        ip_tos            80:75    DSCP, the upper 6 bits of the TOS or traffic
                                    class byte
14       ip_label          74:55    IPv6 flow label, 0 for IPv4
10       l4_src            54:39    TCP or UDP source port, ICMP type
11       l4_dst            38:23    TCP or UDP destination port, ICMP code
12       flags             22:15    [22:20] user, [19] parse_incomplete,
                                    [18] tunnel, [17] vlan_tagged,
                                    [16] ip_fragment, [15] header_malformed
none     reserved          14:0     zero
=======  ================  =======  ==============================================

The field number is the bit of the field-enable map of a profile (section
4.1). The twelve OpenFlow fields and the flags keep the numbers they had in
the 256-bit key of release 1.0. All 8 flag bits are enabled together by
field 12. The reserved bits are never part of a profile mask.

An IPv4 address a.b.c.d is carried as the IPv4-mapped IPv6 address
::ffff:a.b.c.d, that is 80 zero bits, 16 one bits and the 32-bit address.
No IPv4 key can therefore equal an IPv6 key in an address field, and an
IPv4 prefix of n bits is an address prefix of 96 + n bits.

3.2 Parser
----------

The nic builds the key of every frame from its first 192 bytes (the
window) by a chain of parse steps, one header a step, directed by the
parse graph of section 3.3. In the rules below ``L`` is the frame length
and ``byte(n)`` the frame's byte n. A window byte at or past the frame's
end reads 0. Multi-byte values are read in network order, and a word is
two bytes, so ``word(n)`` is {byte(n), byte(n+1)}.

Steps. The parse starts in state 0 at offset 0. A step takes the header of
its state's kind at the current offset, finds the header's length and its
32-bit lookahead, and searches the transition table for {state,
lookahead}. The valid transition of lowest index that matches decides the
outcome. It ends the parse when its ``last`` or ``malformed`` bit is set
and otherwise names the next state, whose step starts at offset + length.
A step that matches no transition ends the parse after its header. Every
step records its header's kind and offset unless the rules below say it
does not.

L2 steps. A state of kind L2 (state 0 and any other state of that kind)
takes an Ethernet header with up to two VLAN tags. Its word at offset + 12
is a tag when it equals an enabled TPID of the graph, and then the word at
offset + 16 is a second tag on the same condition. With n tags (0 to 2) the
header is 14 + 4n bytes long, its EtherType is the word at offset + 12 + 4n,
and its lookahead is {EtherType, 0x0000}. A third tag is not parsed, so its
TPID is the EtherType.

Other steps. For every other kind the state's entry gives the length and
the lookahead::

  length    = (byte(offset + length_at) & length_mask) x (length_by_8 ? 8 : 4)
              + length_base
  lookahead = {word(offset + look_a), word(offset + look_b)}

``look_a``, ``look_b`` and ``length_base`` are even, so every header starts
at an even offset.

Header checks. The table below gives the checks of a step, in the order in
which they are made. The first that applies decides. A header that fails
one is not recorded, so none of its fields reaches the key. A header that
ends past the window sets parse_incomplete also when the frame ends before
it, because the length of a frame longer than 320 bytes is not known by
the time the key leaves.

=====================================================  ====================
Case                                                   Outcome
=====================================================  ====================
a byte that the step reads (below) lies past byte 191  parse_incomplete, end
the header ends past the window (offset + length       parse_incomplete, end
> 192)
the header ends past the frame (offset + length > L)   header_malformed, end
kind IPv4 with version (byte 0 bits 7:4) not 4 or      header_malformed, end
IHL (byte 0 bits 3:0) below 5
kind IPv6 with version (byte 0 bits 7:4) not 6         header_malformed, end
the matching transition has ``malformed`` set          header_malformed, end
=====================================================  ====================

Stages. The parse runs through ten stages, one a cycle, and every stage
carries out at most one step. A step runs in the first stage after that of
the previous step in which every byte that it reads is usable, and the
first step runs in stage 1. Beat 0 of the frame (bytes 0 to 63) is usable
from stage 1, beat 1 (bytes 64 to 127) from stage 4 and beat 2 (bytes 128
to 191) from stage 6. An L2 step reads bytes offset to offset + 21. Any
other step reads its two lookahead words and, when length_mask is not
zero, its length byte. These stages are the latest at which the stream
rules of section 2.3 deliver each beat, so they hold whether the beats
come back to back or paced, and a frame's key never depends on the timing
of its beats. A parse that has not ended after stage 10 sets
parse_incomplete.

Key fields. Key fields are taken from the recorded headers that follow the
last recorded tunnel header, or from all recorded headers when there is no
tunnel header. Below, the L2 header is the last recorded header of kind
L2, the IP header is the last one of kind IPv4 or IPv6, and the L4 header
is the last one of kind ports or ICMP-like. Offsets are those of the
header named.

==============  ===============================================================
Field           Source
==============  ===============================================================
eth_dst         L2 header bytes 0 to 5
eth_src         L2 header bytes 6 to 11
eth_type        EtherType of the L2 header (the word after its tags)
vlan_tagged     1 when the L2 header has a tag
vlan_pcp        bits 15:13 of the TCI (bytes 14 and 15) of its first tag
vlan_id         bits 11:0 of that TCI
ip_src          IPv4: bytes 12 to 15 in IPv4-mapped form. IPv6: bytes 8 to 23
ip_dst          IPv4: bytes 16 to 19 in IPv4-mapped form. IPv6: bytes 24 to 39
ip_tos          IPv4: byte 1 bits 7:2. IPv6: {byte 0 bits 3:0, byte 1 bits
                7:6}, the upper 6 bits of the traffic class
ip_label        IPv6: {byte 1 bits 3:0, byte 2, byte 3}. IPv4: 0
ip_proto        IPv4: byte 9. IPv6: byte 0 of the last header of kind skip
                or IPv6 fragment recorded after the IP header, or byte 6 of
                the IP header when there is none
ip_fragment     IPv4: MF (byte 6 bit 5) is set or the fragment offset {byte 6
                bits 4:0, byte 7} is not 0. IPv6: the last IPv6 fragment
                header recorded after the IP header has M (byte 3 bit 0) set
                or its offset {byte 2, byte 3 bits 7:3} not 0
l4_src          ports: bytes 0 and 1. ICMP-like: {0x00, byte 0}
l4_dst          ports: bytes 2 and 3. ICMP-like: {0x00, byte 1}
tun_vni         bytes 4 to 6 of the last recorded tunnel header
tunnel          1 when a tunnel header was recorded
user            OR of the user bits of the matching transition of every step
                that fails none of the header checks above it, one with the
                malformed bit included
in_port         the receive port, 0 or 1
==============  ===============================================================

A field without a source is 0. The IP fields are 0 when there is no IP
header, and the L4 fields are 0 when there is no IP header or no L4 header.
header_malformed and parse_incomplete come from the checks above, and at
most one of them is set.

In the lookup variant there is no parser. ``key_i`` is used as given,
including in_port and the flags.

3.3 Parse graph
---------------

The parse graph is shared by both ports. It holds four TPID values, a
state table of 32 entries and a transition table of 64 entries. The
header kind of a state is one of those below. Kinds are fixed in hardware
because the key fields and the editor depend on them.

====  ==============  ============================================================
Kind  Name            Header
====  ==============  ============================================================
0     skip            any header that gives no key field, such as an IPv6
                      extension header
1     IPv4            IPv4 header
2     IPv6            IPv6 fixed header
3     IPv6 fragment   IPv6 fragment header
4     ports           TCP, UDP or a header of the same start (source port at
                      bytes 0 and 1, destination port at bytes 2 and 3)
5     ICMP-like       ICMP or ICMPv6 (type at byte 0, code at byte 1)
6     tunnel          tunnel header with its VNI at bytes 4 to 6, such as
                      VXLAN or GENEVE
7     L2              Ethernet header with up to two tags
====  ==============  ============================================================

A state entry holds the fields below. State 0 is the start state. It is
fixed to kind L2 and cannot be written.

============  ======  ============================================================
Field         Bits    Meaning
============  ======  ============================================================
kind          3       header kind
look_a        6       byte offset of the upper lookahead word, even, 0 to 62
look_b        6       byte offset of the lower lookahead word, even, 0 to 62
length_at     4       byte offset of the length byte, 0 to 15
length_mask   8       mask of the length byte, 0 for a constant length
length_by_8   1       the masked byte counts 8-byte units, else 4-byte units
length_base   8       bytes added to the length, even, 0 to 254
============  ======  ============================================================

A transition entry holds the fields below. It matches when it is valid,
``((state xor state_value) & state_mask) == 0`` and ``((lookahead xor
value) & mask) == 0``, so a mask bit of 1 must match.

===========  ======  ============================================================
Field        Bits    Meaning
===========  ======  ============================================================
valid        1       the entry takes part in the search
state_value  5       state to match
state_mask   5       state bits that must match
value        32      lookahead to match
mask         32      lookahead bits that must match
next_state   5       state of the next step
last         1       end the parse after this header
malformed    1       set header_malformed and end the parse, header not recorded
user         3       user flags ORed into the key
===========  ======  ============================================================

Every frame is parsed by one graph from its first step to its last. The
host writes a shadow copy of the graph and commits it (section 3.4). The
registers are listed in section 8.7.

3.4 Graph commits
-----------------

The graph has an active and a shadow copy. Register writes go to the
shadow, and a write of 1 to GRAPH_CTRL.commit makes the shadow active. A
frame is parsed by the graph that was active for it in the cycle of its
first beat on rx. Every frame whose first beat is valid on rx in or after
the cycle in which ``bvalid`` of the commit write rises is parsed by the
committed graph, and every earlier frame by the graph before it. Both
ports take the new graph at the same cycle, whether they are idle, between
frames or inside one.

The commit is pending from its write until the last frame parsed by the
previous graph has left stage 10, at most 12 cycles after ``bvalid``.
The previous copy is then loaded with the committed graph, so that the
shadow again equals the active graph, GRAPH_STATUS.pending falls and
GRAPH_STATUS.done is set. A write of 1 to done in that same cycle leaves
it set. While a commit is pending, every write to a TPID, state or
transition register (the read-only registers of state 0 included) and a
second commit get SLVERR and change nothing. Reads are always answered and return the graph written
last, which during a pending commit is the committed one.

A reset, also in the middle of a pending commit, sets both copies to the
reset graph of section 3.5 and clears GRAPH_STATUS.

3.5 Reset graph
---------------

Both copies reset to the graph below, which parses Ethernet with up to two
tags (TPID 0x8100 or 0x88A8), IPv4 with options and fragments, TCP, UDP
and ICMP. TPID2 and TPID3 are disabled and every other state is kind skip
with all other fields 0. With it every frame receives the key of release
1.0 in the layout of section 3.1. In particular a non-first IPv4 fragment
ends the parse after its IPv4 header and leaves the L4 fields 0, and the
deepest byte read is the TCP header end at byte 101 (two tags and 40
bytes of IPv4 options).

The state entries are given first (lengths and offsets in bytes).

=====  ==========  ======  ======  =========  ===========  ===========  ===========
State  Kind        look_a  look_b  length_at  length_mask  length_by_8  length_base
=====  ==========  ======  ======  =========  ===========  ===========  ===========
0      L2          n/a     n/a     n/a        n/a          n/a          n/a
1      IPv4        6       8       0          0x0F         0            0
2      ports TCP   0       2       0          0x00         0            20
3      ports UDP   2       0       0          0x00         0            8
4      ICMP-like   0       0       0          0x00         0            4
=====  ==========  ======  ======  =========  ===========  ===========  ===========

The transitions follow. Entries 4 to 63 are invalid (every field 0). A
state mask of 0x1F matches the state exactly, and no entry has last,
malformed or user bits set. State 1 reads {flags and fragment offset,
TTL and protocol}, so its entries match a zero fragment offset and one
protocol.

=====  =====  ==========  ===========  ==========  ====================================
Entry  State  Value       Mask         Next state  Meaning
=====  =====  ==========  ===========  ==========  ====================================
0      0      0x08000000  0xFFFF0000   1           EtherType 0x0800
1      1      0x00000006  0x1FFF00FF   2           offset 0, protocol 6 (TCP)
2      1      0x00000011  0x1FFF00FF   3           offset 0, protocol 17 (UDP)
3      1      0x00000001  0x1FFF00FF   4           offset 0, protocol 1 (ICMP)
=====  =====  ==========  ===========  ==========  ====================================

3.6 IPv6 and VXLAN graph
------------------------

The graph below adds IPv6 with hop-by-hop, routing, destination options,
fragment and AH headers, ICMPv6, and VXLAN on UDP port 4789 with its inner
Ethernet frame. It keeps states 0 to 4 and entries 0 to 3 of the reset
graph and adds the states below.

=====  ================  ==========  ======  ======  =========  ===========  ===========  ===========
State  Header            Kind        look_a  look_b  length_at  length_mask  length_by_8  length_base
=====  ================  ==========  ======  ======  =========  ===========  ===========  ===========
5      IPv6              IPv6        6       0       0          0x00         0            40
6      HBH, routing,     skip        0       0       1          0xFF         1            8
       destination
7      AH                skip        0       0       1          0xFF         0            8
8      fragment          IPv6 frag.  0       2       0          0x00         0            8
9      VXLAN             tunnel      0       0       0          0x00         0            8
=====  ================  ==========  ======  ======  =========  ===========  ===========  ===========

Each IPv6 and extension state has its next-header byte in lookahead bits
31:24, so one dispatch of eight entries serves states 5 to 8. States 6 and
7 share their entries through the state mask 0x1E. The fragment state's
entries also require a zero fragment offset (lookahead bits 15:3), so a
non-first fragment ends the parse after its fragment header. The added
transitions are given below. Entries 31 to 63 stay invalid.

=======  =========================  ==========  ==========  ===============================
Entries  State (value / mask)       Value       Mask        Next state
=======  =========================  ==========  ==========  ===============================
4        0 / 0x1F                   0x86DD0000  0xFFFF0000  5 (EtherType 0x86DD)
5-12     5 / 0x1F                   nh << 24    0xFF000000  by next header nh, list below
13-20    6 / 0x1E                   nh << 24    0xFF000000  by next header nh, list below
21-28    8 / 0x1F                   nh << 24    0xFF00FFF8  by next header nh, list below
29       3 / 0x1F                   0x12B50000  0xFFFF0000  9 (UDP destination port 4789)
30       9 / 0x1F                   0x08000000  0x08000000  0 (VXLAN I flag set)
=======  =========================  ==========  ==========  ===============================

Each group of eight entries takes the next headers in this order: 0
(hop-by-hop) to 6, 43 (routing) to 6, 60 (destination options) to 6, 44
(fragment) to 8, 51 (AH) to 7, 6 (TCP) to 2, 17 (UDP) to 3 and 58
(ICMPv6) to 4. Any other next header, such as 59 or 50 (ESP), matches
nothing and ends the parse, with ip_proto set to it.

A VXLAN frame gives the key of its inner frame, with tunnel = 1 and
tun_vni the VNI. The outer headers are not in the key. The longest frame
that this graph must parse in full is VXLAN over IPv6 with a tag on each
Ethernet header and an extension header in the inner IPv6 frame. Its eight
steps run in stages 1 to 8, the inner L4 header starting at byte 140. With
two tags on each Ethernet header the same frame needs stage 9, and its last
header must still end within the window, so an inner extension header of
up to 32 bytes fits before a TCP header.

3.7 Programming the graph
-------------------------

A driver changes the graph as below.

1. Read GRAPH_STATUS until pending = 0.
2. Write the TPID, state and transition registers that differ from the
   graph wanted. The shadow is not used for parsing, so the order of these
   writes is free.
3. Write 1 to GRAPH_CTRL. Every frame that arrives after the response is
   parsed by the new graph.
4. Wait for GRAPH_STATUS.done, by polling or by the graph interrupt
   (section 12), and write 1 to it to clear it.

A write that gets SLVERR in steps 2 or 3 came during a pending commit and
changed nothing. It can be written again after step 1.

4. Classification
=================

Every key is looked up in all banks and in the ternary table in one lookup
cycle. The result is the matching rule of highest priority, or a miss.

4.1 Profiles and exact banks
----------------------------

Bank b has profile b. A profile holds a 15-bit field-enable map (bit n
enables field number n of section 3.1), a source and a destination prefix
length (0 to 128) and a 32-bit hash seed. Its mask is ``profile_mask`` of
the shared package: every bit of an enabled field is 1 and every bit of a
disabled field is 0, except that ip_src and ip_dst keep only their leading
``src_prefix`` or ``dst_prefix`` bits (a prefix of 0 masks the whole
address). After reset every profile is all zero, so every key masks to zero
in every bank.

An entry holds a masked key, a rule ID and a priority. Bank b matches key K
when one of its entries holds K & mask_b. A bank holds each masked key at
most once, so a bank gives at most one match. The host may give keys
unmasked in commands, and the bank masks them with its profile.

The bucket of a masked key M is chosen by a CRC-32C hash with the bank's
seed. The hash is computed bit by bit, starting from the seed, with the
reflected polynomial 0x82F63B78, feeding key bit 511 first down to bit 0,
and without final inversion::

  crc = seed
  for i = 511 downto 0:
      feedback = crc[0] xor M[i]
      crc = (crc >> 1) xor (feedback ? 0x82F63B78 : 0)

With R = log2(BANK_ENTRIES / 8) row bits, the entry lives in bucket
``crc[R-1:0]`` of half A, in bucket ``crc[16+R-1:16]`` of half B, or in the
stash. These are ``crc32c_key``, ``bucket_a`` and ``bucket_b`` of the shared
package. As a check value, seed 0x12345678 and the key below (in_port 1,
eth_type 0x0800, ip_src ::ffff:10.0.0.1, ip_dst ::ffff:10.0.0.2, UDP, ports
1234 and 80, every other field 0) give crc = 0x3D148B04, bucket 0x304 of
half A and 0x114 of half B at the default size::

  0x00010000000000000000000000000000000800000000000000000000000001ff
    fe1400000200000000000000000001fffe140000042200000002690028000000

The placement of entries is visible only through FULL completions
(section 9). With random keys each bank reaches at least 90% occupancy
before its first FULL.

4.2 Ternary entries
-------------------

The ternary table has TCAM_ENTRIES slots. A valid slot s holds a 512-bit
value, a 512-bit mask, a priority and a rule ID. It matches key K when
``((K xor value) & mask) == 0``, so a mask bit of 1 means the bit must
match. Invalid slots never match.

4.3 Resolution
--------------

Among the matching bank entries and ternary slots, the one of highest
priority (16-bit, unsigned, larger wins) gives the result. Ties are broken
in a fixed order: a lower bank wins over a higher bank, any bank wins over
the ternary table, and a lower ternary slot wins over a higher one.

The result has the fields below.

========  ==========================================  ==============
Field     Hit                                         Miss
========  ==========================================  ==============
hit       1                                           0
rule_id   rule ID of the winner                       0
prio      priority of the winner                      0
action    action of rule_id, as last written          all zero
========  ==========================================  ==============

The action is stored per rule ID, so it follows the rule when the exact
engine moves its entry. The host must not give the same rule ID to two
installed rules. The block does not check this, and two such rules share
one action and one set of counters.

5. Actions
==========

5.1 Action word
---------------

An action is the 234-bit packed word below (``inv_action_t``). Bit 0 is the
least significant bit of command register ACT0.

===========  ========  ======================================================
Field        Bits      Meaning
===========  ========  ======================================================
kind         233:232   0 FORWARD, 1 DROP, 2 TO_HOST, 3 reserved
queue        231:224   output queue (tdest)
vlan_op      223:222   0 KEEP, 1 SET, 2 PUSH, 3 POP
vlan_tci     221:206   TCI for SET and PUSH
set_eth_src  205       rewrite eth_src
eth_src      204:157   new source MAC
set_eth_dst  156       rewrite eth_dst
eth_dst      155:108   new destination MAC
set_ip_src   107       rewrite IPv4 source
ip_src       106:75    new IPv4 source
set_ip_dst   74        rewrite IPv4 destination
ip_dst       73:42     new IPv4 destination
set_dscp     41        rewrite DSCP
dscp         40:35     new DSCP
set_l4_src   34        rewrite TCP or UDP source port
l4_src       33:18     new source port
set_l4_dst   17        rewrite TCP or UDP destination port
l4_dst       16:1      new destination port
dec_ttl      0         decrement the IPv4 TTL
===========  ========  ======================================================

Kind 3 is reserved. A command that writes an action of kind 3 (EXACT_INSERT,
EXACT_MODIFY, TCAM_WRITE and TCAM_MODIFY) completes BAD_ARG and changes
nothing (section 9.2), so an installed rule never holds it.

5.2 Disposition
---------------

A hit frame is handled by the first rule of the list below that applies.
The IP header, the L4 header and the reach of the editor are those of
section 5.3.

1. kind = DROP. The frame is dropped and counted in DROP_ACTION. The other
   fields are ignored.
2. The key has tunnel = 1 and the action has set_ip_src, set_ip_dst,
   set_dscp, set_l4_src, set_l4_dst or dec_ttl set. The key describes the
   inner headers, and an edit of them would leave the outer lengths and
   checksums wrong, so the frame is not delivered. It is counted in
   EDIT_HOST, and an exception record with reason TUNNEL_EDIT is offered.
3. dec_ttl = 1 on a frame with an IP header whose TTL (IPv4 byte(o+8)) or
   hop limit (IPv6 byte(o+7)) is 0 or 1. The frame is dropped, counted in
   DROP_TTL, and an exception record with reason TTL is offered.
4. An edit that applies to the frame writes a byte past the editor's reach.
   The frame is not delivered. It is counted in EDIT_HOST, and an
   exception record with reason REACH is offered.
5. kind = FORWARD. The edited frame is delivered to ``queue``.
6. kind = TO_HOST. An exception record with reason TO_HOST is offered, and
   the edited frame is also delivered to ``queue``.

A miss is handled by the miss policy of its port (section 6.5). Every
delivered frame can still be dropped as output-full (section 6.3).

5.3 Header edits
----------------

A delivered hit frame is edited as its action says. The editor takes the
headers from the parse of the frame (section 3.2), so an edit acts on the
headers that the key describes. Offsets below are those of the received
frame. The result is the same as making the field rewrites on the received
frame and then applying the VLAN operation.

* The outer Ethernet header is the frame's first header, at byte 0. The
  MAC and VLAN edits always act on it, also on a tunneled frame.
* The IP header is the IPv4 or IPv6 header whose fields are in the key, at
  offset ``o``. A frame has one when the key has header_malformed = 0 and
  the parse recorded an IP header.
* The L4 header is the ports header whose fields are in the key, at offset
  ``p``. A frame has one when it has an IP header, the parse recorded a
  ports header and ip_proto is 6 (TCP) or 17 (UDP). A non-first fragment
  never has one, because its parse ends before the L4 header.

The edits are listed below.

========  ===================================================================
Edit      Effect
========  ===================================================================
SET       When the outer Ethernet header has a tag, bytes 14 and 15 (outer
          TCI) := vlan_tci. No effect on a frame without one.
PUSH      Insert {0x81, 0x00, vlan_tci[15:8], vlan_tci[7:0]} at byte 12, so
          the new tag is outermost and the frame grows by 4 bytes. A frame
          that had two tags leaves with three.
POP       When the outer Ethernet header has a tag, remove bytes 12 to 15,
          so the frame shrinks by 4 bytes. No effect on a frame without
          one. The frame is not padded.
MAC       set_eth_dst writes bytes 0 to 5 and set_eth_src bytes 6 to 11.
IPv4      On an IPv4 IP header, set_ip_src writes bytes o+12 to o+15,
          set_ip_dst bytes o+16 to o+19, set_dscp byte(o+1)[7:2] (ECN bits
          kept) and dec_ttl byte(o+8) - 1.
IPv6      On an IPv6 IP header, set_dscp writes the upper 6 bits of the
          traffic class, {byte(o)[3:0], byte(o+1)[7:6]} (ECN bits
          byte(o+1)[5:4] kept), and dec_ttl writes byte(o+7) - 1 (the hop
          limit). set_ip_src and set_ip_dst do not apply, because the
          action carries IPv4 addresses.
L4 ports  On an L4 header, set_l4_src writes bytes p, p+1 and set_l4_dst
          bytes p+2, p+3.
========  ===================================================================

An IP or L4 edit whose header the frame does not have is not made, and
the frame is delivered with its other edits, as are a frame whose key has
header_malformed set (MAC and VLAN edits only) and an IPv6 frame with
set_ip_src or set_ip_dst.

The editor's reach is bytes 0 to 127 of the received frame. An edit that
applies writes the bytes of its field and of every checksum that it
updates (section 5.4). The L4 checksum, at p+16 and p+17 for TCP and at
p+6 and p+7 for UDP, counts as written by every L4 port edit and by every
IPv4 address edit on a frame with an L4 header, whatever its value. When
one of these bytes lies past byte 127, no edit is made and rule 4 of
section 5.2 sends the frame to the host. With the reset graph every
written byte lies within the reach. The TCP and UDP states of a graph must
give their headers a length that covers the checksum (20 and 8 bytes in the
graphs of sections 3.5 and 3.6), because the frame's end is checked against
the header length only. With a shorter ports header, a frame that ends
before the checksum is edited without its checksum update.

The cases in which an edit is not made are listed below with the outcome.

==============================================  ================================
Case                                            Outcome
==============================================  ================================
IP or L4 edit on a tunneled frame               not delivered, TUNNEL_EDIT record
dec_ttl with TTL or hop limit 0 or 1            dropped, TTL record
edit that writes a byte past byte 127           not delivered, REACH record
IP or L4 edit without its header, or on a       edit skipped, frame delivered
frame with header_malformed set
set_ip_src or set_ip_dst on IPv6                edit skipped, frame delivered
L4 edit with ip_proto other than 6 or 17        edit skipped, frame delivered
SET or POP without an outer tag                 edit skipped, frame delivered
==============================================  ================================

5.4 Checksums
-------------

Checksums are updated incrementally by equation 3 of RFC 1624, HC' =
~(~HC + ~m + m'), for every changed 16-bit word.

* The IPv4 header checksum (bytes o+10, o+11) covers the address, DSCP and
  TTL edits. IPv6 has no header checksum, so its DSCP and hop limit edits
  change no checksum.
* The TCP (p+16, p+17) or UDP (p+6, p+7) checksum covers the port edits
  and, through the pseudo-header, the IPv4 address edits. It is updated
  only on a frame with an L4 header. ICMP and ICMPv6 checksums are never
  changed.
* Over IPv4 a received UDP checksum of 0 (no checksum) stays 0, and a
  computed UDP checksum of 0x0000 is sent as 0xFFFF. Over IPv6 a UDP
  checksum is always updated, and a computed 0x0000 is sent as 0xFFFF, so
  an IPv6 UDP checksum is never made zero.

When the received checksum was correct, the result equals a full
recomputation. An incorrect received checksum stays incorrect by the same
amount.

6. Frame handling in the nic
============================

6.1 Ingress checks
------------------

Each rx port checks every frame and drops the frames below whole, before
classification. When several reasons apply, the frame is counted once, by
the first reason in this order.

============  ==================================================================
Reason        Condition
============  ==================================================================
not-ready     the first beat arrives while the block is not ready (section 13)
oversize      the frame is longer than 9,216 bytes. The frame is dropped at the
              beat that passes 9,216 bytes and the rest of it, up to tlast, is
              discarded.
MAC error     ``tuser`` is 1 on the tlast beat
runt          the frame is shorter than 60 bytes
late          see section 6.4
============  ==================================================================

A frame of exactly 60 bytes and one of 9,216 bytes are classified. A
dropped frame never appears on tx or in an exception record.

After reset the port discards every beat up to and including the first
beat with tlast, without counting it, because a frame may have been in
progress. The first frame counted is the one that starts after that beat.

6.2 Latency and cut-through
---------------------------

A frame whose fate is known when its first beat is due on tx is cut
through, and its first beat leaves a fixed time after it came in. This
time is PASS_LATENCY, counted from the cycle in which the first beat is
valid on rx to the cycle in which the same frame's first beat is first
valid on tx. PASS_LATENCY is 48 cycles on both ports, whether the beats of
the frame come back to back or paced as section 2.3 allows. The
requirement is at most 48 cycles, constant for a port while its sink is
ready.

A frame is cut through when its last beat arrives at most W_CT cycles
after its first beat. W_CT is 34 cycles, so a frame whose beats come back
to back is cut through up to 35 beats (2,240 bytes). With input within
line rate every frame of up to 1,008 bytes is cut through, because rule 1
of section 2.3 then delivers its last beat by t + ceil((1,008 - 64) x
0.036) = t + 34. A longer frame is held in the output FIFO until its last
beat has arrived (store-and-forward), so a MAC error or oversize drop
still removes it whole. The constant latency holds for cut-through frames
that find their port's output FIFO empty and no earlier frame of the port
in its editor input FIFO, which only tag pushes on frames beyond line rate
can fill.

With input within line rate (section 2.3) on both ports and every sink
ready, no frame is dropped as late or output-full.

6.3 Output FIFO
---------------

Each tx port has an output FIFO of 512 beats. A frame to be delivered is
admitted only if the FIFO has room for it when its first beat is due,
counting beats held or reserved by frames already admitted. A cut-through
frame needs ceil(L / 64) beats, plus one when its action pushes a tag. A
store-and-forward frame needs 145 beats, the maximum frame with a push. A
frame releases the beats that it does not use when its last beat is written
to the FIFO. A frame without room is dropped whole and counted in
DROP_OUT_FULL. The FIFO is never overrun, and back-to-back 9,216-byte
frames pass without drop while the sink is ready.

6.4 Late frames
---------------

Each frame's result must be ready when its first beat reaches the end of
the fixed delay line. The frame also needs room in its port's editor input
FIFO and a free slot in its port's frame-op queue toward the statistics
unit. If one of these is missing the frame is dropped whole as late and
counted in DROP_LATE. A late frame is not classified, so it raises no
completion, no counter of a rule and no exception record. Results and
frames are matched by sequence number, so a late frame never shifts the
results of later frames. With input within line rate (section 2.3) no
frame is late.

Input beyond line rate is legal on rx, for example a one-beat frame on
every cycle of both ports. Under any rx input, and whatever the tx and exc
sinks and the host do, every frame that passes the ingress checks is
classified or dropped whole as late, and every classified frame is
delivered or dropped whole as section 5.2 says. No queue of the packet path
overflows and no completion is lost, so the identities of section 6.6 hold
once the input stops and the queues have drained. The table below gives
where an overload takes effect.

====================  =============================  =========================
Queue                 Overload                       Outcome
====================  =============================  =========================
key queue, 1 key      keys of both ports above one   key discarded, frame late
per port              per cycle
result FIFO           none, a result leaves when     none
                      its frame is due or at once
                      if its frame has passed
frame-op queue,       hits faster than the           frame late
4 ops per port        statistics unit counts them
editor input FIFO     tag pushes on closely spaced   frame late
                      frames
output FIFO           sink slower than the frames    output-full (section 6.3)
exception record      no token or no room            record refused (section
                                                     7.2)
====================  =============================  =========================

A frame that is not classified still retires its lookup through the
frame-op queue, one discard operation per frame, sent when a slot is free.
An operation waits until it enters the queue. While 8 or more wait, the port's later frames are dropped as late
and their keys are not looked up, so the number waiting stays bounded
however slowly the statistics unit takes operations. After a long overload
the first frames can therefore be late for a few cycles more.

6.5 Misses
----------

A missed frame offers an exception record with reason MISS. The frame
itself follows the port's miss policy in register MISS_CFG. It is
delivered unedited to the port's miss queue with ``tuser`` = {0, 0}, or
dropped and counted in DROP_MISS. A frame takes the MISS_CFG value in force
when its result is taken, 38 cycles after its first rx beat. The record
does not depend on the policy or on output FIFO room.

6.6 Frame completion and accounting
-----------------------------------

A frame that passes the ingress checks and is not late raises a frame
completion once its lookup result has been taken and its last beat has
passed the ingress checks. The result is taken when the first beat reaches
the end of the delay line, 38 cycles after it was valid on rx, and a last
beat has passed the checks 4 cycles after it was valid. With ``t`` the cycle
of the first rx beat and ``l`` that of the last, the completion is therefore
raised in cycle max(t + 38, l + 4), as the table below gives for each kind
of frame.

=================  ===========  ===============================================
Frame              Completion   Limiting event
=================  ===========  ===============================================
cut-through        t + 38       first beat at the end of the delay line
store-and-forward  l + 4        last beat through the ingress checks
=================  ===========  ===============================================

W_CT is 34 cycles because a frame is cut through exactly when its last beat
has passed the checks by the time its result is taken. The last beat of a
store-and-forward frame can come before its first beat reaches the end of
the delay line (from l = t + 35), that is before the lookup result is
needed. The completion still never waits for the lookup, because the
result is taken by cycle t + 38, at least one cycle before l + 4. This
holds for every span from 35 cycles up, whether the beats come back to
back or paced as rule 1 allows.

The completion counts HITS or MISSES of the port and, for a hit, adds one
packet and the frame's received length to the rule's counters (section
11). Frames dropped later by action, TTL, miss policy or output-full are
still counted as hits or misses.

Once the ports are idle and every FIFO has drained, the port counters
satisfy the three identities below, modulo 2^32. The first holds per
port after every run and is the accounting rule of the block.

* FRAMES_IN = HITS + MISSES + DROP_RUNT + DROP_MAC_ERR + DROP_OVERSIZE +
  DROP_NOT_READY + DROP_LATE
* frames on tx = HITS + MISSES - DROP_ACTION - DROP_TTL - EDIT_HOST -
  DROP_MISS - DROP_OUT_FULL
* EXC_SENT + EXC_REFUSED = MISSES + DROP_TTL + EDIT_HOST + TO_HOST hits
  that are not counted in DROP_TTL or EDIT_HOST

BYTES_IN adds the length of every frame counted in FRAMES_IN, limited to
9,280 bytes (the bytes up to the beat that passes 9,216 bytes) for a longer
frame.

7. Exception records
====================

7.1 Record format
-----------------

An exception record is two header beats followed by the first min(L, 128)
bytes of the frame as received (before edits), in one or two beats, with
tlast on the last beat. A record is therefore 3 or 4 beats. The first
header beat carries the frame's key as parsed, unmasked, in ``tdata[511:0]``
(``inv_exc_hdr_t.key``). The second carries the metadata below
(``inv_exc_meta_t``) in ``tdata[44:0]``, with zeros above. Both header beats
have ``tkeep`` all ones. The frame beats use ``tkeep`` as on rx.

=========  ========  ============================================================
Field      Bits      Content
=========  ========  ============================================================
reason     44:42     1 MISS, 2 TO_HOST, 3 TTL, 4 TUNNEL_EDIT, 5 REACH (section 5.2)
port       41        receive port
seq        40:33     internal frame sequence number (informative only)
hit        32        0 for MISS, 1 for every other reason
rule_id    31:14     rule ID, 0 for MISS
length     13:0      received frame length in bytes
=========  ========  ============================================================

A port's records are offered in frame order, each once its frame beats have
been read from the delay line. With t the cycle of the frame's first rx
beat, c its completion (section 6.6) and n the number of frame beats of the
record (1 for a frame of up to 64 bytes, otherwise 2), a record is offered
in cycle max(c + 1, t + 39 + n), and no earlier than one cycle per frame
beat after the port's previous record. The record of a cut-through frame
is thus offered at c + 2 or c + 3 when the previous record does not hold it
back. A record whose store-and-forward frame is dropped at ingress after
its result was taken holds the next record back in the same way but is not
offered, so a frame dropped at ingress, including a long frame that ends
with a MAC error, never raises one.

7.2 Rate limit and merge
------------------------

Every record needs, in the cycle in which it is offered (section 7.1), a
token from its port's token bucket and room for a whole record in its
port's record FIFO. Each bucket holds up to ``token_burst`` tokens and
gains one every ``token_period`` cycles (register TOKEN_CFGn) while it
holds fewer, counted from the cycle in which it fell below ``token_burst``.
A record offered at least ``token_period`` cycles after the record that
emptied the bucket finds a token. The bucket is full after reset and after
every write of its TOKEN_CFGn register, including a write that repeats the
value the register holds. A write of one port's register leaves the other
port's bucket unchanged. A write and a record of its port offered in the
same cycle are taken write first. The record is decided against the
refilled bucket and, when accepted, takes one of its tokens, so at most
token_burst records are accepted between a write and the next token gain.

Each port's record FIFO holds 8 whole records, the largest burst. A record
stops counting against its port's room when the exc sink accepts its key
beat. While the exc sink is ready and each port's token_period is at least
8 cycles, no record that has a token is refused for room. A record without a token or
without room is not sent. It is counted in EXC_REFUSED and the frame is not
affected. An accepted record is counted in EXC_SENT.

Records of one port leave in frame order. The two ports' records are
merged round-robin, one whole record at a time, so beats of two records
never interleave. Records offered by both ports in the same cycle are both
accepted if each has a token and room, and their order on the stream is
free.

8. Register map
===============

8.1 Access rules
----------------

Registers are 32 bits wide at 4-byte aligned offsets of a 12-bit address
space. Address bits 1:0 and ``wstrb`` are ignored, so every write writes
the whole register. ``awprot`` and ``arprot`` are ignored. A write to a
read-only register is ignored and a read of a write-only register returns
0, both with an OKAY response. An access to an unmapped offset gets SLVERR,
and a read of one returns 0. Writes take effect in the order of their
responses. Reserved bits read 0 and are ignored on write.

8.2 Summary
-----------

The registers below exist in both variants unless noted. Access is RO
(read-only), RW, W1C (write one to clear) or WO (write-only, the write
itself acts).

==============  ============  ======  ===========  =======================================
Offset          Name          Access  Reset        Description
==============  ============  ======  ===========  =======================================
0x000           ID            RO      0x494E5610   block identifier and release
0x004           CONFIG        RO      build        parameters of the build
0x008           STATUS        RO      see 8.3      ready and queue levels
0x00C           IRQ_STATUS    RO      0x0          interrupt causes
0x010           IRQ_ENABLE    RW      0x0          interrupt cause enables
0x014           ERROR         W1C     0x0          error flags
0x018           DB_REFUSED    RO      0x0          refused doorbells, wrapping
0x01C           AGE_TICK      RW      0x0          cycles per aging tick, 0 = off
0x020           RESERVE       RW      0x3          lookup key reservation
0x024           MISS_CFG      RW      0x01000100   per-port miss policy
0x028           TOKEN_CFG0    RW      0x00080010   port 0 token bucket
0x02C           TOKEN_CFG1    RW      0x00080010   port 1 token bucket
0x030           EVT_DROPS     RO      0x0          events refused by a full queue, wrapping
0x040           CMD_CTRL      RW      0x0          opcode, bank, clear, tag
0x044           CMD_RULE      RW      0x0          rule ID
0x048           CMD_PRIO      RW      0x0          priority and idle timeout
0x04C           CMD_SLOT      RW      0x0          ternary slot and retire slot
0x050           CMD_PROF      RW      0x0          profile field enables and prefixes
0x054           CMD_SEED      RW      0x0          profile hash seed
0x058           DOORBELL      WO      n/a          queue the staged command
0x0A0 - 0x0BC   CMD_ACT0-7    RW      0x0          action, word n
0x0C0           CPL_HEAD      RO      0x0          oldest completion
0x0C4           CPL_DATA0_L   RO      0x0          its data0, bits 31:0
0x0C8           CPL_DATA0_H   RO      0x0          its data0, bits 63:32
0x0CC           CPL_DATA1_L   RO      0x0          its data1, bits 31:0
0x0D0           CPL_DATA1_H   RO      0x0          its data1, bits 63:32
0x0D4           CPL_POP       WO      n/a          remove the oldest completion
0x0E0           EVT_HEAD      RO      0x0          oldest event
0x0E4           EVT_RULE      RO      0x0          its rule ID
0x0E8           EVT_INFO      RO      0x0          its information word
0x0EC           EVT_POP       WO      n/a          remove the oldest event
0x100 - 0x13C   CNT port 0    RO      0x0          counters of port 0 (lookup: of keys)
0x140 - 0x17C   CNT port 1    RO      0x0          counters of port 1 (nic only)
0x200 - 0x23C   CMD_KEY0-15   RW      0x0          key or ternary value, word n
0x240 - 0x27C   CMD_MASK0-15  RW      0x0          ternary mask, word n
0x280 - 0xBFC   GRAPH         RW      see 8.7      parse graph (nic only, section 8.7)
==============  ============  ======  ===========  =======================================

Every other offset is unmapped, including 0x034 to 0x03C, 0x05C to 0x09C,
0x0D8, 0x0DC, 0x0F0 to 0x0FC, 0x180 to 0x1FC, 0x280 to 0x3FC outside the
registers of section 8.7, 0x500 to 0x7FC and 0xC00 upward. In the lookup
variant 0x140 to 0x17C and the registers of section 8.7 are unmapped as
well.

8.3 Global registers
--------------------

ID identifies the block and its release. This is release 1.0.

======  =======  ==========================================
Bits    Field    Value
======  =======  ==========================================
3:0     minor    minor release number, 0
7:4     major    major release number, 1
31:8    block    0x494E56 ("INV" in ASCII)
======  =======  ==========================================

CONFIG reads back the build parameters in the fields below.

======  ===============  ===================================
Bits    Field            Value
======  ===============  ===================================
3:0     num_banks        NUM_BANKS
7:4     bank_entries_lg  log2(BANK_ENTRIES), 10 to 14
11:8    tcam_entries_lg  log2(TCAM_ENTRIES), 6 to 11
15:12   tcam_slice_bits  TCAM_SLICE_BITS, 4 or 8
16      lookup_variant   1 in inv_fce_lookup, 0 in inv_fce_nic
======  ===============  ===================================

STATUS shows the state of the block and of its queues.

======  =========  =============================================================
Bits    Field      Meaning
======  =========  =============================================================
0       ready      the initialization sweep has ended (section 13)
1       cmd_full   the command FIFO holds 8 commands, a doorbell would be refused
2       cmd_busy   a queued or executing command has not posted its completion
12:8    cpl_level  entries in the completion queue, 0 to 16
20:16   evt_level  entries in the event queue, 0 to 16
======  =========  =============================================================

IRQ_STATUS and IRQ_ENABLE share the bit layout below. Section 12 describes
the causes. In the lookup variant IRQ_ENABLE.graph reads 0 and ignores
writes.

====  =====  ===========================================
Bit   Field  Cause
====  =====  ===========================================
0     cpl    completion queue not empty
1     evt    event queue not empty
2     error  ERROR is not zero
3     graph  GRAPH_STATUS.done is set (nic only, 0 in the lookup variant)
====  =====  ===========================================

ERROR latches the errors below. Writing a 1 clears a bit, and a new error
in the same cycle as the clear leaves the bit set.

====  =============  ===========================================================
Bit   Field          Set when
====  =============  ===========================================================
0     doorbell_full  a doorbell was refused because the command FIFO was full
1     evt_overflow   an expiry event was refused because the event queue was full
====  =============  ===========================================================

AGE_TICK holds the number of cycles per aging tick (section 11.2) in all
32 bits. The value 0 stops aging. No tick comes after the response to
its write, so no pass starts after it, and a pass already running ends
normally. DB_REFUSED and EVT_DROPS are 32-bit
counts that wrap from 0xFFFFFFFF to 0. RESERVE bits 3:0 set the key reservation of the
lookup variant (section 14.1) and have no effect in the nic.

MISS_CFG sets the miss policy of both ports. It is read and written in both
variants and acts only in the nic.

======  =================  ======  ===========================================
Bits    Field              Reset   Meaning
======  =================  ======  ===========================================
7:0     miss_queue0        0       tdest of port 0 missed frames
8       miss_to_queue0     1       1 deliver port 0 misses, 0 drop them
23:16   miss_queue1        0       tdest of port 1 missed frames
24      miss_to_queue1     1       1 deliver port 1 misses, 0 drop them
======  =================  ======  ===========================================

TOKEN_CFG0 and TOKEN_CFG1 set the token bucket of port 0 and port 1
(section 7.2). Every write fills the bucket of its port, whatever the
value written.

======  ============  ======  ===================================================
Bits    Field         Reset   Meaning
======  ============  ======  ===================================================
15:0    token_period  16      cycles per token, 0 acts as 1
19:16   token_burst   8       bucket size, 0 refuses every record, above 8 acts as 8
======  ============  ======  ===================================================

8.4 Command staging registers
-----------------------------

The host writes a command into the staging registers below and then writes
any value to DOORBELL (section 9). Each command uses only the fields listed
for its opcode in section 9.1 and ignores the rest. The staging registers
keep their values after a doorbell and read back as written. Every bit of
CMD_KEYn and CMD_MASKn, the key's reserved bits included, is stored and
reads back as written.

=========  ======  ============  ===============================================
Register   Bits    Field         Meaning
=========  ======  ============  ===============================================
CMD_CTRL   3:0     opcode        section 9.1
CMD_CTRL   6:4     bank          bank and profile number
CMD_CTRL   7       clear         STATS_READ clears the counters it reads
CMD_CTRL   31:16   tag           returned in the completion
CMD_RULE   17:0    rule_id       rule ID
CMD_PRIO   15:0    prio          priority
CMD_PRIO   31:16   timeout       idle timeout in ticks, 0 = never
CMD_SLOT   10:0    slot          ternary slot
CMD_SLOT   26:16   retire_slot   ternary slot to retire
CMD_SLOT   31      retire_en     retire retire_slot with this write
CMD_PROF   14:0    field_en      bit n enables field number n (section 3.1)
CMD_PROF   23:16   src_prefix    ip_src prefix length, 0 to 128
CMD_PROF   31:24   dst_prefix    ip_dst prefix length, 0 to 128
CMD_SEED   31:0    seed          hash seed
CMD_KEYn   31:0    key           key bits 32n+31 to 32n
CMD_MASKn  31:0    mask          ternary mask bits 32n+31 to 32n
CMD_ACTn   31:0    action        action bits 32n+31 to 32n (ACT7: 9:0 only)
=========  ======  ============  ===============================================

8.5 Completion and event queues
-------------------------------

The completion queue and the event queue hold 16 entries each. The head
registers show the oldest entry and reading them never removes it. A write
of any value to CPL_POP or EVT_POP removes the oldest entry, and has no
effect on an empty queue. A pop in the cycle in which an entry is posted
into the empty queue has no effect, and the entry stays. While a queue is
empty its head and data registers read 0.

========  ======  =======  =====================================================
Register  Bits    Field    Meaning
========  ======  =======  =====================================================
CPL_HEAD  0       valid    the queue is not empty
CPL_HEAD  7:4     opcode   opcode of the command
CPL_HEAD  11:8    status   0 OK, 1 EXISTS, 2 NOT_FOUND, 3 FULL, 4 BUSY, 5 BAD_ARG
CPL_HEAD  31:16   tag      tag of the command
EVT_HEAD  0       valid    the queue is not empty
EVT_HEAD  7:4     kind     1 EXPIRY
EVT_RULE  17:0    rule_id  rule the event refers to
EVT_INFO  31:0    info     0 for EXPIRY
========  ======  =======  =====================================================

8.6 Counters
------------

Each counter block holds the 32-bit counters below, read-only, wrapping and
cleared only by reset. The block of port 0 starts at 0x100 and that of
port 1 at 0x140. In the lookup variant only the block at 0x100 exists.
There FRAMES_IN counts accepted keys, BYTES_IN adds their key_len_i, HITS
and MISSES count results, and every other counter reads 0.

======  ==============  ==================================================
Offset  Name            Counts
======  ==============  ==================================================
0x00    FRAMES_IN       frames seen after the post-reset resynchronization
0x04    BYTES_IN        bytes of those frames (section 6.6)
0x08    HITS            classified frames that hit a rule
0x0C    MISSES          classified frames that missed
0x10    DROP_RUNT       ingress drops, shorter than 60 bytes
0x14    DROP_MAC_ERR    ingress drops, MAC error
0x18    DROP_OVERSIZE   ingress drops, longer than 9,216 bytes
0x1C    DROP_NOT_READY  ingress drops, block not ready
0x20    DROP_LATE       drops as late (section 6.4)
0x24    DROP_OUT_FULL   drops for lack of output FIFO room
0x28    DROP_ACTION     drops by a DROP action
0x2C    DROP_TTL        drops by TTL expiry
0x30    DROP_MISS       missed frames dropped by the miss policy
0x34    EXC_SENT        exception records accepted for sending
0x38    EXC_REFUSED     exception records refused (no token or no room)
0x3C    EDIT_HOST       hit frames not delivered for an edit (TUNNEL_EDIT, REACH)
======  ==============  ==================================================

8.7 Parse graph registers
-------------------------

The registers below exist only in the nic and address the shadow copy of
the parse graph (section 3.4). In the lookup variant their offsets are
unmapped. Reset values are those of the reset graph (section 3.5).

==============  ==============  ======  ===========  =======================================
Offset          Name            Access  Reset        Description
==============  ==============  ======  ===========  =======================================
0x280           GRAPH_CTRL      WO      n/a          bit 0 commit
0x284           GRAPH_STATUS    RO/W1C  0x0          commit state
0x290 - 0x29C   TPID0-3         RW      section 3.5  TPID values
0x400 - 0x4F8   STATEn_A        RW      section 3.5  state n at 0x400 + 8n
0x404 - 0x4FC   STATEn_B        RW      section 3.5  state n at 0x404 + 8n
0x800 - 0xBF0   TRANSn_VALUE    RW      section 3.5  transition n at 0x800 + 16n
0x804 - 0xBF4   TRANSn_MASK     RW      section 3.5  transition n at 0x804 + 16n
0x808 - 0xBF8   TRANSn_STATE    RW      section 3.5  transition n at 0x808 + 16n
0x80C - 0xBFC   TRANSn_ACTION   RW      section 3.5  transition n at 0x80C + 16n
==============  ==============  ======  ===========  =======================================

A write of 1 to GRAPH_CTRL bit 0 commits the shadow. A write of 0 has no
effect.

GRAPH_STATUS has the fields below.

====  =======  ======  ============================================================
Bit   Field    Access  Meaning
====  =======  ======  ============================================================
0     pending  RO      a commit is pending
1     done     W1C     a commit has completed since the bit was last cleared
4     copy     RO      the copy that is active, 0 or 1, informative only
====  =======  ======  ============================================================

The TPID, state and transition registers have the fields below. Their
meaning is given in section 3.3. The registers of state 0 are read-only
and read kind 7 with every other field 0. Bit 0 of look_a, look_b and
length_base is always 0.

=============  ======  ============  ============================================
Register       Bits    Field         Reset graph
=============  ======  ============  ============================================
TPIDn          15:0    tpid          0x8100, 0x88A8, 0, 0
TPIDn          16      enable        1, 1, 0, 0
STATEn_A       2:0     kind          section 3.5
STATEn_A       13:8    look_a
STATEn_A       21:16   look_b
STATEn_A       27:24   length_at
STATEn_A       28      length_by_8
STATEn_B       7:0     length_mask
STATEn_B       15:8    length_base
TRANSn_VALUE   31:0    value         section 3.5
TRANSn_MASK    31:0    mask
TRANSn_STATE   4:0     state_value
TRANSn_STATE   12:8    state_mask
TRANSn_STATE   31      valid
TRANSn_ACTION  4:0     next_state
TRANSn_ACTION  8       last
TRANSn_ACTION  9       malformed
TRANSn_ACTION  14:12   user
=============  ======  ============  ============================================

9. Commands
===========

The host changes the tables with commands. A doorbell copies the staging
registers into an 8-entry command FIFO. Commands execute one at a time in
FIFO order, and each posts exactly one completion into the completion
queue, in the same order. A command starts only while the block is ready
and the completion queue has room for its completion, so a full completion
queue delays commands but never loses a completion.

A doorbell that finds 8 commands waiting is refused. Its write gets
SLVERR, ERROR.doorbell_full is set, DB_REFUSED is incremented and the
command is not queued. The command being executed does not count against
the 8 entries.

9.1 Opcodes
-----------

The opcodes, the staging fields each uses and their effect are listed
below. "Key" means the CMD_KEY words and "action" the CMD_ACT words.

===  ============  ================================  ===========================================
Op   Name          Fields used                       Effect
===  ============  ================================  ===========================================
0    NOP           tag                               none, completes BAD_ARG
1    EXACT_INSERT  bank, key, rule_id, prio,         adds key & mask_bank to the bank with
                   timeout, action                   rule_id and prio, writes the action,
                                                     clears the rule's counters and arms its
                                                     idle timer
2    EXACT_DELETE  bank, key                         removes the entry of key & mask_bank and
                                                     disarms its rule's idle timer
3    EXACT_MODIFY  bank, key, prio, timeout, action  rewrites prio and action of the entry of
                                                     key & mask_bank, sets its rule's timeout
                                                     and re-arms its idle timer
4    TCAM_WRITE    slot, key (value), mask,          fills an invalid slot and makes it valid,
                   rule_id, prio, timeout, action,   writes the action, clears the counters and
                   retire_en, retire_slot            arms the idle timer. With retire_en the
                                                     retire slot becomes invalid at the same
                                                     commit point and its rule is disarmed
5    TCAM_MODIFY   slot, prio, timeout, action       rewrites prio and action of a valid slot,
                                                     sets the timeout and re-arms the timer
6    TCAM_DELETE   slot                              makes a valid slot invalid and disarms its
                                                     rule's idle timer
7    PROFILE_SET   bank, field_en, src_prefix,       sets the profile of an empty bank
                   dst_prefix, seed
8    STATS_READ    rule_id, clear                    reads the rule's counters, and clears them
                                                     when clear = 1
===  ============  ================================  ===========================================

Opcodes 9 to 15 complete with BAD_ARG and change nothing. Every command
uses the tag field of CMD_CTRL, returned in its completion.

9.2 Statuses
------------

A command whose status is not OK changes no table, action, counter or
idle timer. Argument checks (BAD_ARG) come first. The statuses are given
below.

=========  ===================================================================
Status     Returned when
=========  ===================================================================
OK         the command was carried out
EXISTS     EXACT_INSERT of a masked key already present in the bank
NOT_FOUND  EXACT_DELETE or EXACT_MODIFY of a masked key absent from the bank,
           TCAM_MODIFY or TCAM_DELETE of an invalid slot
FULL       EXACT_INSERT finding no free way in either bucket, no relocation
           path of at most four moves and no free stash entry
BUSY       TCAM_WRITE to a valid slot, PROFILE_SET of a bank holding an entry
BAD_ARG    bank >= NUM_BANKS (exact commands and PROFILE_SET), rule_id >=
           RULE_IDS (EXACT_INSERT, TCAM_WRITE, STATS_READ), slot or
           retire_slot (with retire_en) >= TCAM_ENTRIES, retire_en with
           retire_slot = slot, a prefix length above 128 (PROFILE_SET), an
           action of kind 3 (EXACT_INSERT, EXACT_MODIFY, TCAM_WRITE,
           TCAM_MODIFY), NOP and opcodes 9 to 15
=========  ===================================================================

Retiring a slot that is already invalid has no effect and does not change
the status. Such a TCAM_WRITE still completes only after drain (section
9.3). A completion carries data0 and data1. STATS_READ with status
OK returns the packet count in data0 and the byte count in data1. Every
other completion carries 0 in both.

9.3 Commit point and drain
--------------------------

Every command that changes the tables has exactly one commit point, the
lookup cycle in which all of its match and action changes take effect
together. Keys looked up before it see the old state and keys looked up
after it see the new state (section 10). The completion is posted after the
commit point.

Three commands take a rule out of the tables: EXACT_DELETE, TCAM_DELETE and
TCAM_WRITE with retire_en. Each completes only after drain, when every
frame or key looked up before its commit point has either raised its
completion, and so been counted in the rule's counters, or been dropped. The rule's counters are then final and
can be read by STATS_READ. The host may give a removed rule's ID to a new
rule only after this completion. Drain waits for frames still being
received on rx to end.

Under full line-rate traffic on both ports a TCAM_WRITE completes within
1,024 cycles of the response to its doorbell write when no other command
is queued or executing, drain excluded. EXACT_INSERT may move up to four
installed entries of its bank before its commit point, and each moved rule
keeps matching in every cycle of the move.

9.4 Insert latency
------------------

An EXACT_INSERT posts its completion within 500 cycles of the response to
its doorbell write, whatever its status (OK, EXISTS or FULL), when no other
command is queued or executing and keys take at most two of every three
cycles. This covers the nic with both ports within line rate (section 2.3)
and the lookup variant at RESERVE = 1, 2 or 3 (section 14.1), whatever keys
are offered. The bound includes the kick search and every move of section
9.3, and it holds for a bank that is already full.

A host that rings one EXACT_INSERT at a time, with doorbell responses at
least that bound apart, therefore never has more than two commands queued
or executing (the one that may still run and the one just rung), and none
of its doorbells is refused. This holds for an insert stream into a full
bank, in which every insert completes FULL.

9.5 Programming sequence
------------------------

A driver brings the block up and changes its tables in the order below.
Each step refers to the section that defines it.

1. After reset, read STATUS until ready = 1 (section 13.2), and read
   CONFIG for the parameters of the build (section 8.3).
2. Send PROFILE_SET for every bank that will hold rules, before its first
   EXACT_INSERT. After reset every profile is all zero, so every key masks
   to zero and a second insert into a bank without its profile completes
   EXISTS (section 4.1).
3. Write AGE_TICK, at least 11 x RULE_IDS when aging is used (section
   11.2), and IRQ_ENABLE. The nic also takes MISS_CFG and TOKEN_CFGn, and
   the lookup variant RESERVE (section 14.1).
4. For each command, write the staging registers that its opcode uses
   (section 9.1) and then DOORBELL. Read CPL_HEAD until valid = 1, check
   its opcode, tag and status, read CPL_DATA for a STATS_READ, and write
   CPL_POP.
5. Give the rule ID of a deleted or retired rule to a new rule only after
   the completion of its delete or retire (section 9.3).

10. Ordering and concurrency
============================

10.1 Lookup cycle
-----------------

Each key is looked up in exactly one cycle, its lookup cycle, and sees
every table, profile and action as they stand in that cycle. Keys are
looked up one per cycle. Table updates use only cycles without a key, so
updates never delay or drop a key. In the nic each port's keys are looked
up in frame order, so once a frame of a port sees a commit, every later
frame of that port sees it too. In the nic a frame is looked up between
t + 12 and t + 18, t being the cycle of its first rx beat. In the lookup
variant keys are looked up in the order they are accepted. A key accepted,
or a frame whose first beat arrives, after the host has read a command's
completion in CPL_HEAD is looked up after that command's commit point.

10.2 Meeting requests
---------------------

Where requests meet on one rule, queue or register, the outcome is fixed
as below, or the order is free as stated.

=====================================  ========================================================
Requests                               Outcome
=====================================  ========================================================
Two commands on one rule               executed and completed in doorbell order
Command and frame hit on one rule      the frame sees the old rule if its lookup precedes
                                       the commit point and the new rule otherwise, never old
                                       priority with new action or the reverse
Key under relocation by an insert      keeps hitting its rule in every cycle
STATS_READ and hits on its rule        hits that left the block well before the doorbell
                                       response are included, hits looked up after the
                                       completion is posted are not, and the order of the
                                       others is free (section 11.1)
STATS_READ with clear and a hit        the hit is either returned and cleared, or left in the
                                       counters after the clear, never lost or counted twice
                                       (section 11.1)
EXACT_INSERT stream into a full bank   every insert completes FULL within the bound of
                                       section 9.4, so a stream at the pace given there
                                       builds no backlog
Aging scan and a hit on one rule       order free: the hit is seen by this visit or the next
Aging scan and a delete of the rule    an expiry event may be queued before the delete's
                                       completion, never after it
Delete and frames in flight            frames looked up before the commit are counted before
                                       the completion (section 9.3)
Rule ID reuse                          only after the completion of the removing command
Doorbell with the command FIFO full    refused with SLVERR, not queued (section 9)
Both ports offer records in one cycle  both accepted if each has a token and room, order on
                                       the stream free (section 7.2)
TOKEN_CFGn write and a record of its   write first: the record is decided against the refilled
port offered in one cycle              bucket and takes one of its tokens (section 7.2)
Completion between a queue read and    the cpl cause stays asserted while the queue is not
an interrupt service                   empty and cannot be cleared by a write, so no
                                       completion is missed
CPL_POP or EVT_POP and a posting into  the pop has no effect and the entry stays (section 8.5)
the empty queue
ERROR set and its clear in one cycle   the bit stays set
Read and write on AXI4-Lite together   order free, the read returns the old or the new value
=====================================  ========================================================

11. Statistics and aging
========================

11.1 Rule counters
------------------

Each rule ID has a 64-bit packet counter, a 64-bit byte counter and a hit
bit. Every hit adds one packet and its byte count (the received frame
length in the nic, key_len_i in the lookup variant) and sets the hit bit.
The counters wrap. They are cleared by EXACT_INSERT and TCAM_WRITE before
the commit point, read by STATS_READ, and cleared by STATS_READ with clear
= 1 in the same atomic step as the read. The hit bit is not readable and
is cleared only by the aging scan, EXACT_INSERT and TCAM_WRITE. After reset the counters
of a rule ID that has not been inserted are not defined.

Each rule's counters are kept in two lanes whose sum is returned. A lane
starts one operation every other cycle, the two lanes in alternate cycles.
An operation is a hit, a host operation (the read or clear of a STATS_READ,
EXACT_INSERT or TCAM_WRITE) or an aging visit, and host operations and
visits use both lanes. In the nic each port counts into its own lane. In
the lookup variant successive hits alternate between the lanes. Hits go
ahead of other operations, but after three hits in a row a lane gives its
next cycle to a waiting host operation or visit, and in the lookup variant
the hit waiting for that cycle moves on to the other lane. Hits therefore
keep at least three of every four operation cycles of a lane, and a host
operation or visit at the head of a lane's queue starts within eight
cycles. A rule hit in every cycle is counted without loss while STATS_READ
and aging still progress.

A hit leaves the block with its result (``res_valid_o``) in the lookup
variant and with its frame completion (section 6.6) in the nic, and it is
counted at most L = 64 cycles later. L covers the keys that the credit of
section 14.1 lets wait for the counters and the frame operations queued in
the nic (section 6.4). A STATS_READ reads the counters in one step between
the response to its doorbell write and the posting of its completion, and
returns every hit counted before that step. Its result therefore lies in
the window below, and the order is free only inside it.

1. Every hit that left the block at least L cycles before the response to
   the doorbell write of the STATS_READ is included.
2. No hit whose key is looked up after the completion of the STATS_READ is
   posted is included.
3. A hit between the two may be included or not. A hit that is not included
   stays in the counters and is returned by a later read.

A STATS_READ with clear = 1 clears exactly the hits it returns. Every hit of
a rule is therefore returned by exactly one read with clear or stays in the
counters, and a rule that has no hit inside the window of a read returns an
exact value.

Under any load on the ports and at any key rate, a STATS_READ posts its
completion within 96 cycles of the response to its doorbell write when no
other command is queued or executing.

11.2 Aging
----------

Each rule ID has an idle timeout in ticks (0 = never), an idle count, an
active flag and a reported flag. EXACT_INSERT and TCAM_WRITE make the
rule active and unreported with idle count 0. EXACT_MODIFY and TCAM_MODIFY
set the new timeout and clear the idle count and the reported flag.
EXACT_DELETE, TCAM_DELETE and a retire make the rule inactive, and an
inactive rule raises no event.

A tick comes every AGE_TICK cycles. At each tick, if no scan pass is
running, the scanner starts a pass that visits every rule ID once. A tick
during a pass is skipped. Each visit of an active rule takes the steps
below.

1. The hit bit is read and cleared.
2. The idle count becomes 0 when the hit bit was set and grows by one
   otherwise, saturating at 65,535.
3. A rule with timeout T > 0, not reported, whose idle count is at least T
   offers an expiry event (EXPIRY, rule ID, info 0).

An accepted event marks the rule reported, and a reported rule raises no
further event until it is inserted again or modified. A hit does not re-arm
it. An event that finds the event queue full is refused. It is counted in
EVT_DROPS, sets ERROR.evt_overflow and leaves the rule unreported, so it is
offered again at the next pass if the rule is still idle.

An idle rule is therefore reported at the T-th consecutive visit that finds
its hit bit clear, counted from its insert or modify or from the last visit
that found a hit.

A pass visits at most one rule ID every two cycles, so it takes at least
2 x RULE_IDS cycles. A pass ends, with the event of its last visit offered
to the event queue, within P = 11 x RULE_IDS cycles of the tick that
started it. P holds under full line-rate traffic on both nic ports, at any
key rate of the lookup variant (RESERVE = 0 included) and with any stream of
commands, because a visit at the head of a lane's queue starts within
eight cycles and commands take at most one of every four operations that
wait.

AGE_TICK must be at least P = 11 x RULE_IDS for every tick to start a pass
(23,232 at the minimum point, 366,080 at the default point and 1,464,320
at the maximum point). With such a tick set before the insert, a rule with
timeout T > 0 that is never hit offers its expiry event between
(T - 1) x AGE_TICK - P and T x AGE_TICK + P cycles after the completion of
its EXACT_INSERT or TCAM_WRITE. A shorter tick is safe, but ticks are then
skipped and idle time is counted in passes. The block never deletes an
expired rule. The host decides and sends the delete.

12. Interrupts
==============

``irq_o`` is a level, high while any bit of IRQ_STATUS & IRQ_ENABLE is set,
and follows a change of a cause or of IRQ_ENABLE within two cycles. The
causes are listed in section 8.3. The cpl and evt causes equal "queue not
empty" and fall only when the host pops the last entry. The error cause is
the OR of the ERROR bits and falls when the host clears them. The graph
cause is GRAPH_STATUS.done and falls when the host writes 1 to it. IRQ_STATUS
itself is read-only. A driver pops completions until CPL_HEAD.valid reads
0, which cannot lose a completion that arrives during its service.

13. Reset
=========

13.1 Effect of reset
--------------------

The block has one clock domain and one reset. While reset is asserted and
until the synchronized reset ends, no port accepts a transfer: the
AXI4-Lite ready signals are low, tx and exc ``tvalid`` are low, rx beats
are ignored and ``key_ready_o`` and ``res_valid_o`` are low. A reset in
mid-frame cuts off a frame in progress on tx or exc, and the sink must
discard it. Commands queued or executing are lost without completion.

Reset sets every register to its reset value, empties the command FIFO,
the completion and event queues, the delay lines, the output and record
FIFOs, clears every counter of section 8.6, every profile and every ternary
valid bit, fills the token buckets, and sets both copies of the parse graph
to the reset graph (section 3.5) with no commit pending. The action and rule counter
memories are not cleared, because insert writes them before a rule can
hit.

13.2 Initialization sweep
-------------------------

After reset the block clears the exact tables and the aging memory. The
sweep ends at most RULE_IDS + 64 cycles after the synchronized reset ends,
and STATUS.ready = 1 shows its end. During the sweep the ports behave as
below.

* Registers can be read and written, and doorbells queue commands, which
  start only after the sweep.
* Frames whose first beat arrives are dropped as not-ready and counted.
* ``key_ready_o`` of the lookup variant is low.

A frame whose first beat arrives after a read of STATUS has returned ready
= 1 is never dropped as not-ready. An AXI4-Lite access offered in the first
cycle after reset, or during reset, waits for its ready and then completes
normally.

14. Lookup variant
==================

14.1 Key port and reservation
-----------------------------

A key is accepted in a cycle in which ``key_valid_i`` and ``key_ready_o``
are both high. ``key_ready_o`` does not depend on ``key_valid_i``. It is low
for the causes below and high otherwise.

===========  ==========================================  ===================================
Cause        Ready is low                                Bound
===========  ==========================================  ===================================
reset        while reset is asserted and until the       2 cycles after ``rst_ni`` rises
             synchronized reset ends
sweep        during the initialization sweep             RULE_IDS + 64 cycles after the
             (section 13.2)                              synchronized reset ends
reservation  in one cycle of every N, where N is the     exactly 1 cycle in N, every cycle
             RESERVE register                            for N = 1, never for N = 0
credit       while 32 accepted keys have not yet been    never for N = 1, 2 or 3, otherwise
             handed to the rule counters                 at most W / 4 + 40 cycles in any
                                                         window of W cycles
===========  ==========================================  ===================================

Reserved cycles are left free for table updates. With N = 0 there is no
reservation, and commands other than STATS_READ make progress only in
cycles in which no key is accepted, so the user must leave idle cycles for
updates. STATS_READ does not use these cycles and keeps its bound of
section 11.1 at any key rate.

The credit keeps every key's hit from being lost. The rule counters take at
least three keys in every four cycles (section 11.1), so the credit can
only bite when keys are accepted faster than that. At the default N = 3,
with a key offered in every cycle, every key hitting one rule and
STATS_READ and aging running, the port therefore accepts a key in exactly
two of every three cycles.

14.2 Results
------------

Each accepted key gives exactly one result, ``res_valid_o`` high exactly
LOOKUP_LATENCY + 1 = 21 cycles after the cycle in which the key was
accepted. Results come in key order and cannot be stalled. The result
fields follow section 4.3, with ``res_meta_o`` equal to the key's
``key_meta_i``. Every hit adds one packet and ``key_len_i`` bytes to the
rule's counters.

14.3 Differences from the nic
-----------------------------

The lookup variant has no packet path, so sections 3.2, 5.2 to 5.4, 6 and 7
do not apply. MISS_CFG and TOKEN_CFGn can be read and written and have no
effect. The counter block at 0x100 counts keys (section 8.6). A delete
drains keys instead of frames, completing once every key looked up before
its commit point has given its result and been counted.
