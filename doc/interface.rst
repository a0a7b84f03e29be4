===================================
Qinling-PSW interface specification
===================================

Qinling-PSW is the transaction layer of a PCIe Gen5 switch. Switch port 0 is
the upstream port, x8 with 512-bit beats. Switch ports 1 to N are the
downstream ports. Each port connects to a data link layer (DLL) through a
transaction-layer interface that carries TLP beats, a nullify strobe, link
status and flow-control credits in both directions. The core forwards TLPs
cut-through from a 64 KB shared buffer, keeps the PCIe ordering rules on every
path, answers the requests it cannot forward, and contains a failing
downstream port so that the other ports keep working.

Software sees one virtual PCI-to-PCI bridge per port. The upstream bridge is
device 0 on the bus above the switch. The bridge of downstream port k is device
k-1 on the internal bus, which is the upstream bridge's secondary bus.

This document specifies everything that is visible at the ports and in the
registers. You can build a reference model and the tests from it without
reading the RTL. Where two events can meet on one address or resource, the
outcome is stated, or the order is stated to be free.

Builds and configuration
========================

One RTL gives two builds. The top ``qps_switch`` takes one parameter of type
``qps_pkg::qps_cfg_t``, and the wrappers ``qps_switch_storage`` and
``qps_switch_accel`` set it to ``QPS_CFG_STORAGE`` and ``QPS_CFG_ACCEL``.
Every figure in this section is a field of that struct.

======================================  =============  ===========================
Item                                    Storage build  Accelerator build
======================================  =============  ===========================
Downstream ports (N, ``num_down``)      4              2
Downstream link width                   x4             x8
Downstream beat width (``down_width``)  256 bits       512 bits
Peer-to-peer between downstream ports   blocked        routed under access control
Vendor ID                               0x0000         0x0000
Device ID, upstream bridge              0x5100         0x5100
Device ID, downstream bridges           0x5101         0x5101
======================================  =============  ===========================

The Vendor ID default is not an assigned identifier. A product sets its own
Vendor ID and Device IDs in the configuration struct.

Credits and buffer
------------------

The switch advertises finite credits for every type on every port. A credit
class of an ingress port holds a fixed number of header credits H and a data
credit allowance that starts at a guaranteed minimum. The guaranteed lines of
a class are H + D/4, where D is the minimum data credits, because a TLP with d
data credits uses at most d/4 + 1 lines of 64 bytes.

=======================  =====  ==============  ====================  ================
Port and class           H      Minimum data    Maximum data credits  Guaranteed lines
=======================  =====  ==============  ====================  ================
Upstream x8, P           32     256             1024                  96
Upstream x8, NP          16     16              512                   20
Upstream x8, CPL         32     256             1024                  96
Downstream x4, P         16     128             512                   48
Downstream x4, NP        8      8               256                   10
Downstream x4, CPL       16     256             512                   80
Downstream x8, P         32     256             1024                  96
Downstream x8, NP        16     16              512                   20
Downstream x8, CPL       32     256             1024                  96
=======================  =====  ==============  ====================  ================

The buffer holds 1,024 lines. It is divided as follows.

==============================================  =============  =================
Share                                           Storage build  Accelerator build
==============================================  =============  =================
Guaranteed lines, all ports and classes         764            636
Nullify reserve (31 per x8 port, 18 per x4)     103            93
Bank reserve                                    129            129
Shared pool                                     28             166
==============================================  =============  =================

The data credits of a class (its allowance) are the credits outstanding at
the partner plus the credits of TLPs that the switch has received and not yet
returned. The allowance grows in steps of 4 credits, each backed by one line
taken from the shared pool, up to 32 times the header credits of the class.
A class grows by one step when the pool is not low and the partner has fewer
credits left than half the allowance or 64 credits, whichever is smaller.
Because of the credit round trip, a class that the partner keeps busy grows
until the pool runs low.

The pool is low from the cycle it holds fewer than 8 free lines until it holds
24 again. While it is low, no class grows, and in each cycle in which a port
returns at least 4 data credits to a class above its minimum, the port cuts
that return by one step and gives the line back to the pool. A class that took
the pool therefore gives lines back as its TLPs leave, until the pool holds 24
free lines or the class is at its minimum, except that when k ports give a line
back in the same cycle the pool can end with up to 23 + k free lines (at most
28 in the storage build and 26 in the accelerator build). A class that stays idle keeps what
it holds, because credits already advertised cannot be taken back. When fc_valid is low, a class with no credits in use
gives all its pool lines back. Header credits never change. A reference model therefore cannot predict the
exact CREDITS_ALLOCATED value. It checks that the credits outstanding at the
partner (CREDITS_ALLOCATED minus CREDITS_RECEIVED, modulo the field size) are
exactly H headers and the minimum data credits when FC initialization starts,
stay at or below H headers and the maximum data credits afterwards, and are
back at or above the minimum once the switch is idle.

Ports
=====

Every signal is synchronous to the rising edge of ``clk``. Inputs are sampled
at the edge and every output is driven from a flop. N is ``CFG.num_down`` and
DW is ``CFG.down_width``. Downstream port k (1 to N) uses array index k-1.

=====================  =====  ====================  ==========================================================
Signal                 Dir    Width                 Meaning
=====================  =====  ====================  ==========================================================
clk                    in     1                     Core clock, 575 MHz
rst_n                  in     1                     Active-low asynchronous reset, synchronized inside
up_rx_valid            in     1                     Receive beat valid (no ready)
up_rx_sop              in     1                     First beat of a TLP
up_rx_eop              in     1                     Last beat of a TLP
up_rx_nullify          in     1                     The TLP ending in this beat is nullified (with eop only)
up_rx_data             in     512                   Beat data, TLP byte i of the beat in bits 8i+7:8i
up_rx_dwords           in     5                     Valid dwords in the eop beat, 1 to 16
up_tx_valid            out    1                     Transmit beat valid
up_tx_ready            in     1                     DLL accepts the beat this cycle
up_tx_sop              out    1                     First beat of a TLP
up_tx_eop              out    1                     Last beat of a TLP
up_tx_nullify          out    1                     The TLP ending in this beat is nullified (with eop only)
up_tx_data             out    512                   Beat data
up_tx_dwords           out    5                     Valid dwords in the eop beat, 1 to 16
up_link_up             in     1                     DL_Up
up_link_speed          in     4                     Negotiated speed, 1 (2.5 GT/s) to 5 (32 GT/s)
up_link_width          in     6                     Negotiated lanes (1, 2, 4 or 8)
up_fc_valid            out    1                     Transaction layer ready, advertised credits valid
up_fc_adv              out    qps_fc_t              CREDITS_ALLOCATED per type
up_fc_limit            in     qps_fc_t              Partner's CREDIT_LIMIT per type
up_fc_inf              in     qps_fc_inf_t          Partner advertised infinite credits for the type
up_fc_limit_valid      in     1                     Partner FC initialization done
dn_rx_valid            in     [N-1:0]               As up_rx_valid, per downstream port
dn_rx_sop              in     [N-1:0]
dn_rx_eop              in     [N-1:0]
dn_rx_nullify          in     [N-1:0]
dn_rx_data             in     [N-1:0][DW-1:0]
dn_rx_dwords           in     [N-1:0][4:0]          1 to DW/32
dn_tx_valid            out    [N-1:0]
dn_tx_ready            in     [N-1:0]
dn_tx_sop              out    [N-1:0]
dn_tx_eop              out    [N-1:0]
dn_tx_nullify          out    [N-1:0]
dn_tx_data             out    [N-1:0][DW-1:0]
dn_tx_dwords           out    [N-1:0][4:0]          1 to DW/32
dn_link_up             in     [N-1:0]
dn_link_speed          in     [N-1:0][3:0]
dn_link_width          in     [N-1:0][5:0]
dn_link_disable        out    [N-1:0]               Hold the link in Disabled
dn_hot_reset           out    [N-1:0]               Propagate hot reset on the link
dn_fc_valid            out    [N-1:0]
dn_fc_adv              out    qps_fc_t [N-1:0]
dn_fc_limit            in     qps_fc_t [N-1:0]
dn_fc_inf              in     qps_fc_inf_t [N-1:0]
dn_fc_limit_valid      in     [N-1:0]
=====================  =====  ====================  ==========================================================

``qps_fc_t`` is a packed struct of six modular counters, from the most
significant end: ``ph[7:0]``, ``nph[7:0]``, ``cplh[7:0]``, ``pd[11:0]``,
``npd[11:0]``, ``cpld[11:0]`` (60 bits). ``qps_fc_inf_t`` is a packed struct of
six flags in the same order (``ph`` in the most significant bit).

Beats
-----

A TLP starts at byte 0 of its first beat, and a beat carries at most one TLP.
The data outputs of a port (tx_data, tx_dwords, and fc_adv) are undefined
while their valid (tx_valid, fc_valid) is low, so a receiver must not sample
them then.
Byte 0 of the TLP (Fmt and Type) is in bits 7:0. Every beat except the eop
beat carries W/32 dwords, where W is the beat width of the port. The dwords
field counts the valid dwords of the eop beat, and bits above them are
undefined. A TLP of one beat has sop and eop in the same beat.

A receive beat is taken in every cycle in which valid is high, because the
receive side has no ready. A transmit beat is accepted in a cycle in which
valid and ready are both high, and the switch holds the beat unchanged while
valid is high and ready is low. Transmit valid can drop between sop and eop,
and in normal operation the switch keeps the beats of one TLP back to back.

Nullify is meaningful only with eop. A nullified TLP does not exist for the
receiver. The switch sends a nullified eop beat when a TLP it has started
forwarding turns out bad. That beat carries no data that matters, and its
dwords field is undefined.

Data link layer contract
========================

The DLLs are testbench models, and they follow this contract. The switch
relies on it.

#. While fc_valid is low the transaction layer is not ready. The DLL then holds
   its link in DL_Down, keeps link_up and fc_limit_valid low and starts no
   receive TLP. The rest of a TLP already started can follow until link_up
   falls. If fc_valid falls while the link is up, the DLL takes the link down.
#. FC initialization uses the fc_adv values present in the cycle fc_valid
   rises. The DLL raises link_up and fc_limit_valid once its own FC
   initialization is done, and fc_limit and fc_inf are valid while
   fc_limit_valid is high.
#. The DLL sends receive beats only while link_up is high, and the beats of one
   TLP are at most 64 cycles apart (the RX gap limit). If beats arrive in
   cycles t and t', then t' - t is at most 64.
#. A receive TLP that the DLL has started when its link fails is ended with a
   nullified eop beat or is cut off by link_up falling. The switch treats both
   the same (see Receive checks).
#. While link_up is low the DLL keeps transmit ready high and discards what it
   takes.
#. A transmit TLP is delivered if and only if its eop beat, with nullify low,
   is accepted in a cycle in which link_up is high. The DLL delivers every such
   TLP to its partner, replaying it if needed. A TLP whose eop is accepted
   with link_up low is not delivered.
#. A nullified TLP consumes no credit on either side.
#. The DLL raises link_up only while link_disable and hot_reset are low, and
   takes the link down within a bounded time after either rises. The DLL
   takes link_up low at the earliest in the cycle after fc_valid falls or
   link_disable or hot_reset rises.

Flow control
------------

Credit counters are modular, 8 bits for headers and 12 bits for data. A TLP
takes one header credit and, if it has a payload, ceil(Length / 4) data
credits, where a Length of 0 means 1,024 dwords. The TLP digest takes no
credit.

fc_adv carries CREDITS_ALLOCATED for each type. It changes only by increments
and never by more than half the field at once. The switch counts every
received TLP except a nullified one against its credits (CREDITS_RECEIVED),
and it returns the credits of a TLP when the TLP has left the switch or has
been dropped, by raising fc_adv.

fc_limit carries the partner's CREDIT_LIMIT. The switch consumes the credits
of a TLP when it sends the sop beat. A TLP is sent only if this holds for its
header type and its data type, where n is the field size::

    (CREDIT_LIMIT - (CREDITS_CONSUMED + need)) mod 2^n <= 2^(n-1)

When the switch
ends a TLP with a nullified eop, or takes back a TLP whose eop was accepted
with link_up low, it restores its CREDITS_CONSUMED. If the partner advertised
infinite credits for a type at initialization (fc_inf set), the switch does not
gate that type on fc_limit.

The DLL models apply a credit round trip of 200 cycles. A credit that the
switch returns on fc_adv in cycle t is used by the partner for TLPs received
from cycle t + 200 on. A TLP that the switch delivers with its eop in cycle t
is returned on fc_limit in cycle t + 200. The configuration defaults meet the
throughput figure with this round trip.

Configuration space
===================

Each bridge has a 4 KB configuration space. The layout is the same in every
bridge, and some fields exist only in the upstream or only in the downstream
bridges.

==============  ===================================================  ===========================
Offset          Structure                                            Bridges
==============  ===================================================  ===========================
0x000 - 0x03F   Type 1 header                                        all
0x040 - 0x07B   PCI Express capability (ID 0x10)                     all
0x080 - 0x08F   MSI capability (ID 0x05), 64-bit address             downstream only
0x100 - 0x187   Vendor-specific extended capability (ID 0x000B)      all
==============  ===================================================  ===========================

Every other offset reads as 0 and ignores writes, and so do the MSI offsets in
the upstream bridge. Each bridge is a single function.

The access types used in the tables are these.

=======  ===================================================================
Type     Meaning
=======  ===================================================================
RO       Read only. Writes are ignored.
RW       Read and write.
RW1C     Set by hardware. Writing 1 clears the bit and writing 0 has no effect.
W1       Writing 1 starts an action. The bit reads 0.
=======  ===================================================================

A sticky register keeps its value through a hot reset and is reset only by
rst_n. Reset values in the tables are those after rst_n and, for registers
that are not sticky, after a hot reset. "Up" and "down" name the upstream and
the downstream bridges, and k is the switch port number of a downstream
bridge.

Each bridge captures a bus number from every Type 0 configuration write that
it completes (the Bus Number field of the request as the bridge receives it)
and uses it in the Requester ID or Completer ID of the TLPs it originates. A
downstream bridge takes a Type 1 write on the internal bus that it completes
as such a write. The
ID of a bridge is that bus number, device 0 for the upstream bridge or device
k-1 for downstream bridge k, and function 0. The captured bus number resets
to 0.

Type 1 header
-------------

======  ===========================  ======  ==============  ===============  =============================================
Offset  Register                     Bits    Access          Reset            Notes
======  ===========================  ======  ==============  ===============  =============================================
0x00    Vendor ID                    15:0    RO              CFG              Vendor ID of the build
0x02    Device ID                    15:0    RO              CFG              Upstream or downstream Device ID of the build
0x04    Command                      0       RO              0                I/O Space Enable, no I/O window
\                                    1       RW              0                Memory Space Enable
\                                    2       RW              0                Bus Master Enable
\                                    6       RW              0                Parity Error Response, no effect
\                                    8       RW              0                SERR# Enable
\                                    10      RW down, RO up  0                Interrupt Disable
\                                    others  RO              0
0x06    Status                       3       RO              0                Interrupt Status (down)
\                                    4       RO              1                Capabilities List
\                                    11      RW1C            0                Signaled Target Abort
\                                    14      RW1C            0                Signaled System Error
\                                    15      RW1C            0                Detected Parity Error
\                                    others  RO              0
0x08    Revision ID                  7:0     RO              0x00
0x09    Class Code                   23:0    RO              0x060400         PCI-to-PCI bridge
0x0C    Cache Line Size              7:0     RW              0x00             No effect
0x0D    Latency Timer                7:0     RO              0x00
0x0E    Header Type                  7:0     RO              0x01             Type 1, single function
0x0F    BIST                         7:0     RO              0x00
0x10    BAR0                         31:0    RO              0                No BARs
0x14    BAR1                         31:0    RO              0
0x18    Primary Bus Number           7:0     RW              0x00
0x19    Secondary Bus Number         7:0     RW              0x00
0x1A    Subordinate Bus Number       7:0     RW              0x00
0x1B    Secondary Latency Timer      7:0     RO              0x00
0x1C    I/O Base                     7:0     RO              0x00             No I/O window
0x1D    I/O Limit                    7:0     RO              0x00
0x1E    Secondary Status             11      RW1C            0                Signaled Target Abort
\                                    14      RW1C            0                Received System Error
\                                    15      RW1C            0                Detected Parity Error
\                                    others  RO              0
0x20    Memory Base                  15:4    RW              0xFFF            Address bits 31:20
\                                    3:0     RO              0
0x22    Memory Limit                 15:4    RW              0x000            Address bits 31:20
\                                    3:0     RO              0
0x24    Prefetchable Memory Base     15:4    RW              0xFFF            Address bits 31:20
\                                    3:0     RO              0x1              64-bit window
0x26    Prefetchable Memory Limit    15:4    RW              0x000            Address bits 31:20
\                                    3:0     RO              0x1
0x28    Prefetchable Base Upper 32   31:0    RW              0xFFFFFFFF       Address bits 63:32
0x2C    Prefetchable Limit Upper 32  31:0    RW              0x00000000       Address bits 63:32
0x30    I/O Base and Limit Upper 16  31:0    RO              0
0x34    Capabilities Pointer         7:0     RO              0x40
0x38    Expansion ROM Base Address   31:0    RO              0                No expansion ROM
0x3C    Interrupt Line               7:0     RW              0x00             No effect
0x3D    Interrupt Pin                7:0     RO              0x01 down, 0 up  INTA
0x3E    Bridge Control               0       RW              0                Parity Error Response, no effect
\                                    1       RW              0                SERR# Enable
\                                    6       RW              0                Secondary Bus Reset
\                                    others  RO              0
======  ===========================  ======  ==============  ===============  =============================================

The windows reset closed. The memory window covers the addresses from
{Memory Base, 0x00000} to {Memory Limit, 0xFFFFF} and is open when the base
is not above the limit. The prefetchable window covers the addresses from
{Base Upper 32, Prefetchable Memory Base, 0x00000} to
{Limit Upper 32, Prefetchable Memory Limit, 0xFFFFF}, compared as 64-bit
values, and is open under the same condition. A 32-bit address is compared
with its upper 32 bits zero.

PCI Express capability
----------------------

======  ===============================  ======  ================  ================  =============================================
Offset  Register                         Bits    Access            Reset             Notes
======  ===============================  ======  ================  ================  =============================================
0x40    Capability ID                    7:0     RO                0x10
0x41    Next Capability Pointer          7:0     RO                0x80 down, 0 up   MSI follows in downstream bridges
0x42    PCI Express Capabilities         3:0     RO                0x2               Capability version
\                                        7:4     RO                0x6 down, 0x5 up  Downstream or upstream switch port
\                                        8       RO                1 down, 0 up      Slot Implemented
\                                        others  RO                0
0x44    Device Capabilities              2:0     RO                0x2               Max_Payload_Size Supported, 512 bytes
\                                        5       RO                1                 Extended Tag Field Supported
\                                        15      RO                1                 Role-Based Error Reporting
\                                        others  RO                0
0x48    Device Control                   0       RW                0                 Correctable Error Reporting Enable
\                                        1       RW                0                 Non-Fatal Error Reporting Enable
\                                        2       RW                0                 Fatal Error Reporting Enable
\                                        3       RW                0                 Unsupported Request Reporting Enable
\                                        7:5     RW                0x0               Max_Payload_Size (0 is 128 bytes)
\                                        8       RW                0                 Extended Tag Field Enable, no effect
\                                        others  RO                0
0x4A    Device Status                    0       RW1C              0                 Correctable Error Detected
\                                        1       RW1C              0                 Non-Fatal Error Detected
\                                        2       RW1C              0                 Fatal Error Detected
\                                        3       RW1C              0                 Unsupported Request Detected
\                                        others  RO                0
0x4C    Link Capabilities                3:0     RO                0x5               Max Link Speed, 32 GT/s
\                                        9:4     RO                lanes             Maximum Link Width (8 up, 4 or 8 down)
\                                        19      RO                1 down, 0 up      Surprise Down Error Reporting Capable
\                                        20      RO                1 down, 0 up      Data Link Layer Link Active Reporting Capable
\                                        22      RO                1                 ASPM Optionality Compliance
\                                        31:24   RO                port              Port Number (0 up, k down)
\                                        others  RO                0
0x50    Link Control                     4       RW down, RO up    0                 Link Disable
\                                        6       RW                0                 Common Clock Configuration, no effect
\                                        7       RW                0                 Extended Synch, no effect
\                                        others  RO                0
0x52    Link Status                      3:0     RO                input             Current Link Speed (link_speed)
\                                        9:4     RO                input             Negotiated Link Width (link_width)
\                                        13      RO                input down, 0 up  Data Link Layer Link Active (link_up)
\                                        others  RO                0
0x54    Slot Capabilities                5       RO                1 down, 0 up      Hot-Plug Surprise
\                                        6       RO                1 down, 0 up      Hot-Plug Capable
\                                        18      RO                1 down, 0 up      No Command Completed Support
\                                        31:19   RO                k down, 0 up      Physical Slot Number
\                                        others  RO                0
0x58    Slot Control                     5       RW down, RO up    0                 Hot-Plug Interrupt Enable
\                                        12      RW down, RO up    0                 Data Link Layer State Changed Enable
\                                        others  RO                0
0x5A    Slot Status                      6       RO                input down, 0 up  Presence Detect State (link_up)
\                                        8       RW1C down, RO up  0                 Data Link Layer State Changed
\                                        others  RO                0
0x5C    Root Control, Root Capabilities  31:0    RO                0                 Not present in a switch port
0x60    Root Status                      31:0    RO                0
0x64    Device Capabilities 2            5       RO                1 down, 0 up      ARI Forwarding Supported
\                                        6       RO                1                 AtomicOp Routing Supported
\                                        others  RO                0
0x68    Device Control 2                 5       RW down, RO up    0                 ARI Forwarding Enable
\                                        8       RW                0                 IDO Request Enable
\                                        9       RW                0                 IDO Completion Enable
\                                        others  RO                0
0x6A    Device Status 2                  15:0    RO                0
0x6C    Link Capabilities 2              7:1     RO                0x1F              Supported Link Speeds, 2.5 to 32 GT/s
\                                        others  RO                0
0x70    Link Control 2                   3:0     RW                0x5               Target Link Speed, no effect
\                                        others  RO                0
0x72    Link Status 2                    15:0    RO                0
0x74    Slot Capabilities 2              31:0    RO                0
0x78    Slot Control 2, Slot Status 2    31:0    RO                0
======  ===============================  ======  ================  ================  =============================================

A Max_Payload_Size value above 512 bytes (2) acts as 512 bytes.

MSI capability
--------------

The MSI capability is present in the downstream bridges only.

======  =======================  ======  ======  =====  ====================================
Offset  Register                 Bits    Access  Reset  Notes
======  =======================  ======  ======  =====  ====================================
0x80    Capability ID            7:0     RO      0x05
0x81    Next Capability Pointer  7:0     RO      0x00
0x82    Message Control          0       RW      0      MSI Enable
\                                3:1     RO      0      Multiple Message Capable, one vector
\                                6:4     RW      0      Multiple Message Enable, no effect
\                                7       RO      1      64-bit Address Capable
\                                others  RO      0      No per-vector masking
0x84    Message Address          31:2    RW      0
\                                1:0     RO      0
0x88    Message Upper Address    31:0    RW      0
0x8C    Message Data             15:0    RW      0
\                                31:16   RO      0
======  =======================  ======  ======  =====  ====================================

Vendor-specific extended capability
-----------------------------------

The vendor-specific extended capability holds containment, error logging,
access control and arbitration. Every register is 32 bits. Fields marked
"down" exist in the downstream bridges and read 0 in the upstream bridge, and
fields marked "up" exist in the upstream bridge only.

======  ==================  =====  =========  ======  ==========  ====================================================================================
Offset  Register            Bits   Access     Sticky  Reset       Field
======  ==================  =====  =========  ======  ==========  ====================================================================================
0x100   QPS_VSEC_CAP        31:0   RO         no      0x0001000B  Extended capability ID 0x000B, version 1, next 0x000
0x104   QPS_VSEC_HDR        31:0   RO         no      0x08810051  VSEC ID 0x0051, revision 1, length 0x088 bytes
0x108   QPS_CTN_CTL         0      RW down    no      1           SURPRISE_EN, surprise link-down trigger enable
\                           1      RW down    no      1           POISON_EN, poisoned posted write trigger enable
\                           2      RW down    no      1           OVERFLOW_EN, receiver overflow trigger enable
\                           3      RW down    no      1           MALFORMED_EN, malformed or truncated TLP trigger enable
\                           4      RW down    no      1           STALL_EN, egress stall trigger enable
\                           8      RW down    no      0           POISON_ARM, arms the poisoned posted write trigger
\                           9      RW down    no      1           CPL_CA, status of completions toward a contained port (1 CA, 0 UR)
\                           10     RW down    no      0           INT_EN, interrupt on containment
0x10C   QPS_CTN_STS         0      RW1C down  no      0           CONTAINED, writing 1 releases the port
\                           5:1    RO down    no      0           TRIGGER, the triggers that latched containment, in the order of QPS_CTN_CTL bits 4:0
\                           8      RO down    no      1           CLOSED, the egress of the port is closed
\                           9      RO down    no      0           HOLDING, the port still holds TLPs of its last link
0x110   QPS_ERR_STS         7:0    RW1C       yes     0           One status bit per error kind
0x114   QPS_ERR_MASK        7:0    RW         yes     0           One mask bit per error kind
0x118   QPS_ERR_SEV         15:0   RW         yes     0x651A      Two severity bits per error kind
0x11C   QPS_LOG_CTL         2:0    RO         yes     0           COUNT, records in the log FIFO (0 to 4)
\                           8      W1         no      0           POP, removes the head record
\                           9      W1         no      0           CLEAR, clears QPS_LOG_FULL_DROPS and every QPS_REASON_COUNT
0x120   QPS_LOG_INFO        0      RO         yes     0           VALID, a head record is present
\                           7:4    RO         yes     0           REASON of the head record
\                           10:8   RO         yes     0           SOURCE_PORT of the head record
0x124   QPS_LOG_HDR0        31:0   RO         yes     0           Header dword 0 of the head record
0x128   QPS_LOG_HDR1        31:0   RO         yes     0           Header dword 1
0x12C   QPS_LOG_HDR2        31:0   RO         yes     0           Header dword 2
0x130   QPS_LOG_HDR3        31:0   RO         yes     0           Header dword 3
0x134   QPS_LOG_FULL_DROPS  31:0   RO         yes     0           Records that found the FIFO full, saturating
0x138   QPS_ACC_CTL         0      RW down    no      0           SV_EN, source validation
\                           1      RW down    no      0           P2P_REDIRECT, send peer requests to the upstream port
0x13C   QPS_EGR_CTL_VEC     4:0    see text   no      see text    Bit p blocks requests from this port to port p
0x140   QPS_ARB_WEIGHT0     31:0   see text   no      see text    Weights of source ports 0 to 3, 8 bits each
0x144   QPS_ARB_WEIGHT1     7:0    see text   no      see text    Weight of source port 4
0x148   QPS_STALL_TIMEOUT   31:0   RW down    no      0x00010000  Egress stall timeout in cycles, 0 disables
0x14C   QPS_RX_GAP_LIMIT    15:0   RO         no      64          RX gap limit in cycles
0x150   QPS_PORT_INFO       2:0    RO         no      port        Switch port number of this bridge
\                           6:4    RO         no      N           Number of downstream ports
\                           8      RO         no      build       P2P, 1 in the accelerator build
0x154   QPS_BUF_STATUS      10:0   RO up      no      1024        FREE_LINES of the shared buffer
\                           26:16  RO up      no      0           ALLOC_LINES of the shared buffer
0x158   reserved            31:0   RO         no      0
0x15C   reserved            31:0   RO         no      0
0x160   QPS_REASON_COUNT0   31:0   RO         yes     0           Records of reason 0, saturating
...     ...                 ...    ...        ...     ...         One register per reason r at 0x160 + 4r
0x184   QPS_REASON_COUNT9   31:0   RO         yes     0           Records of reason 9
======  ==================  =====  =========  ======  ==========  ====================================================================================

Bits not listed read 0 and ignore writes.

The error kinds and their default severities are these. The severity field of
kind i is bits 2i+1:2i of QPS_ERR_SEV, with 0 for ERR_COR, 1 for ERR_NONFATAL,
and 2 or 3 for ERR_FATAL.

===  ==============  ============  ===========================================================================================
Bit  Kind            Default       Set when
===  ==============  ============  ===========================================================================================
0    MALFORMED       ERR_FATAL     A TLP is dropped as MALFORMED or TRUNCATED
1    OVERFLOW        ERR_FATAL     A TLP is dropped as OVERFLOW
2    UNSUPPORTED     ERR_NONFATAL  A TLP is dropped as UNSUPPORTED, or a request is answered with UR by a routing rule
3    UNEXPECTED_CPL  ERR_COR       A completion is dropped as UNEXPECTED_CPL
4    ACCESS          ERR_NONFATAL  A TLP is dropped as ACCESS, or a request is answered with CA by access control
5    POISONED        ERR_NONFATAL  A poisoned TLP is received
6    SURPRISE_DOWN   ERR_FATAL     A surprise link-down happens (down)
7    STALL           ERR_NONFATAL  The egress stall timer expires (down)
===  ==============  ============  ===========================================================================================

The log reason codes (the REASON field and the QPS_REASON_COUNT index) are
these.

====  ==============  ============================================================================================================================
Code  Reason          TLP
====  ==============  ============================================================================================================================
0     MALFORMED       Malformed TLP received, dropped
1     OVERFLOW        TLP beyond the advertised credits (receiver overflow), dropped
2     UNSUPPORTED     Posted request or message that nothing claims, Vendor_Defined Type 0 for the switch, I/O or locked posted traffic, dropped
3     UNEXPECTED_CPL  Completion whose Requester ID routes nowhere, dropped
4     ACCESS          Access-control violation of a posted TLP or completion, dropped
5     CONTAINED       Received on a contained port, dropped
6     PORT_CLOSED     Posted TLP or completion discarded toward a closed egress port
7     TRUNCATED       Receive TLP abandoned by the RX gap limit, dropped
8     POISONED        Poisoned TLP received and forwarded or answered (not a drop), or a poisoned posted write dropped by an armed downstream port
9     ERROR_MSG       Error message from a downstream device dropped because SERR# Enable is clear
====  ==============  ============================================================================================================================

QPS_EGR_CTL_VEC bit 0 and the bit of the bridge's own port are RO 0. In the
accelerator build the bit of the other downstream port is RW with reset 0. In
the storage build peer-to-peer is blocked by the build, so the bits of the
other downstream ports are RO 1. In the upstream bridge the register reads 0.

QPS_ARB_WEIGHT holds one 8-bit weight per source port (port p in bits
8p+7:8p, counting across the two registers). The field of a port that can
send to this egress is RW with reset 8, and the others are RO 0. Port 0 is a
source of every downstream egress, every downstream port is a source of the
upstream egress, and in the accelerator build each downstream port is a source
of the other. A weight of 0 acts as 1. After the generator, the egress
serves its source ports in deficit round robin. It refills a port by 32 data
credits times its weight and charges a TLP its data credits plus one, so the
shares of sources that all have TLPs waiting follow their weights.

The log header registers show the TLP header with TLP byte 4i in bits 31:24 of
QPS_LOG_HDRi and byte 4i+3 in bits 7:0. The header is logged as received. It
has 4 dwords if bit 5 of byte 0 (Fmt bit 0) is set and 3 dwords otherwise, and
dwords beyond the header or beyond the received TLP read 0.
Configuration accesses
----------------------

Configuration requests are served only when they arrive at the upstream port.
A configuration request arriving at a downstream port is answered with UR.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Request at the upstream port
     - Target
   * - Type 0, device 0, function 0
     - Upstream bridge
   * - Type 0, any other device or function
     - UR
   * - Type 1, bus equal to the upstream Secondary Bus Number, device d below N, function 0
     - Bridge of downstream port d+1
   * - Type 1, bus equal to the upstream Secondary Bus Number, any other device or function
     - UR
   * - Type 1, bus equal to the Secondary Bus Number of bridge k
     - Converted to Type 0 and forwarded to port k if the device is 0 or ARI Forwarding Enable of bridge k is set, otherwise UR
   * - Type 1, bus above the Secondary Bus Number and not above the Subordinate Bus Number of bridge k
     - Forwarded to port k unchanged
   * - Type 1, any other bus
     - UR

The rows are tried from the top, and downstream bridges in ascending k, so
overlapping bus ranges resolve to the first match. Configuration requests are
not gated by Memory Space Enable or Bus Master Enable. The conversion changes
only bit 0 of the Type field, so a TLP digest stays valid, and the rest of the
header is forwarded unchanged.

A local configuration write changes only the bytes enabled by First DW BE. RO
bits ignore the write, RW1C bits are cleared where a 1 is written, and W1 bits
start their action. A configuration read returns all four bytes of the
register dword at the request's register address. A poisoned configuration
write changes nothing and is answered with UR, with the completer ID of the
bridge it addresses, like any other local configuration access. Its
completion is not ordered with those of other local configuration requests.
It sets the POISONED and UNSUPPORTED error kinds and Detected Parity Error in
the upstream bridge, which received it, and nothing in the bridge it
addresses.

The switch serves local configuration requests one at a time, in the order
they arrive, and their completions leave in that order. A write takes effect,
including any change of an output such as dn_link_disable or dn_hot_reset,
before its completion's sop beat is sent. A TLP whose header beat is received
after the completion's eop beat has been accepted is handled with the new
value. A TLP whose header beat is received before the write request's header
beat is handled with the old value. A TLP in between can see either. The same
holds for a bridge event (a link change, a containment or an error) that
falls between the write request's header beat and its completion's eop beat:
the event can be handled with the old or the new value of the enables it
reads, and the messages it sends follow that value. A read returns the
register as it was in some cycle between the request's eop beat and its
completion's sop beat.

Routing
=======

The switch routes a TLP by its type, using the registers of the bridges. A
TLP is forwarded to one port, to every open downstream port (broadcast), to
the switch itself, or is answered or dropped. When a rule says "unsupported",
a non-posted request is answered with UR and a posted request or message is
dropped with reason UNSUPPORTED. The bridges are tried in ascending k wherever
ranges or windows of several bridges could match.

Memory requests
---------------

Memory reads, memory writes, AtomicOps and address-routed messages are routed
by address. An address is claimed by a bridge when it falls in the bridge's
memory window or its prefetchable window.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Memory request from the upstream port
     - Outcome
   * - Memory Space Enable of the upstream bridge is clear
     - unsupported
   * - The upstream bridge does not claim the address
     - unsupported
   * - Downstream bridge k claims the address and its Memory Space Enable is set
     - forwarded to port k
   * - No downstream bridge claims it with Memory Space Enable set
     - unsupported

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Memory request from downstream port k
     - Outcome
   * - Bridge k claims the address
     - unsupported
   * - Bus Master Enable of bridge k is clear
     - unsupported
   * - Bridge j (j not k) claims the address with Memory Space Enable set
     - peer request to port j
   * - The upstream bridge claims the address
     - unsupported
   * - Bus Master Enable of the upstream bridge is clear
     - unsupported
   * - Otherwise
     - forwarded to the upstream port

The rows are tried from the top. A peer request goes through access control
(see Access control) before it is forwarded.

I/O requests (IORd, IOWr) and locked reads (MRdLk) are answered with UR,
whatever their address.

Completions
-----------

Completions are routed by the bus number of their Requester ID and are not
gated by any enable. A completion from the upstream port goes to the first
downstream port k whose bridge has Secondary Bus Number <= bus <=
Subordinate Bus Number. A completion from downstream port k goes to the
upstream port if the bus is outside the upstream bridge's
secondary-to-subordinate range. Inside that range it goes to another
downstream port j whose range holds the bus (a peer completion). The upstream
range is checked first, so a downstream bridge that has not been given bus
numbers yet (0 to 0) never claims a completion for the root complex during
enumeration. Every other completion is dropped as
UNEXPECTED_CPL, including completions addressed to a bridge of the switch,
because the switch never issues a non-posted request. A peer completion is
forwarded in the accelerator build and is dropped as ACCESS in the storage
build.

Messages
--------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Routing (Type[2:0])
     - Outcome
   * - 000 to root complex
     - From a downstream port, forwarded to the upstream port. Error messages are subject to SERR# Enable (see Error messages from devices). From the upstream port, unsupported.
   * - 001 by address
     - Routed like a memory write.
   * - 010 by ID
     - Routed by the target ID. From the upstream port, a bus in the range of bridge k goes to port k, and the internal bus (upstream Secondary Bus Number) or the ID of the upstream bridge is local. From port k, the internal bus is local, a bus outside the upstream bridge's secondary-to-subordinate range goes to the upstream port, and inside it the range of another downstream bridge gives a peer message. Every other target is unsupported.
   * - 011 broadcast
     - From the upstream port, sent to every open downstream port. From a downstream port, unsupported.
   * - 100 local
     - Local.
   * - 101 gathered to root complex
     - From a downstream port, forwarded to the upstream port. From the upstream port, unsupported.

A local message is consumed by the switch without a completion or a log
record, with two exceptions. A Vendor_Defined Type 0 message is dropped as
UNSUPPORTED. Assert_INTx and Deassert_INTx messages from a downstream port
drive the INTx aggregation (see Interrupts), and from the upstream port they
are consumed. The switch does not gather PME_TO_Ack messages, so each one
from a downstream port is forwarded upstream.

A broadcast skips every downstream port that is closed when the broadcast is
routed, without a record. A broadcast has no other outcome than being sent on
the ports it was queued at, and it counts as forwarded once when every one of
them has sent it or has closed.

Access control
--------------

Access control applies to TLPs received on a downstream port. Its settings
are in QPS_ACC_CTL and QPS_EGR_CTL_VEC of the bridge of that port. It is
applied after the receive checks and in this order:

#. Source validation. With SV_EN set, a TLP whose Requester ID bus (requests
   and messages) or Completer ID bus (completions) is outside the port's
   secondary-to-subordinate range is a violation.
#. Peer-to-peer redirect. With P2P_REDIRECT set, a peer request or an ID-routed
   peer message is sent to the upstream port instead, if Bus Master Enable of
   the upstream bridge is set, and is unsupported otherwise.
#. Egress control. A peer request or message to port j whose bit j in
   QPS_EGR_CTL_VEC is set is a violation. In the storage build those bits are
   fixed at 1, so every peer request that is not redirected is a violation.

Source validation is applied before every routing rule. A TLP that fails it
is a violation even where the routing tables would make it unsupported (for
example a memory request to the port's own window), and no UR answer or
UNSUPPORTED record is given for it. Redirect and egress control apply only to
the peer requests and peer messages that routing finds.

A violating non-posted request is answered with CA. A violating posted
request, message or completion is dropped as ACCESS. Both set the ACCESS
error kind of the port's bridge. Peer completions are not subject to egress
control.

TLPs the switch originates
==========================

The switch originates completions to the requests it answers, error messages,
INTx messages and MSI writes. Each originated TLP has TD, EP and AT clear and
carries no digest.

Completions
-----------

The switch answers a request with UR or CA when the routing or access rules
say so, or when the port it is routed to is closed, and it completes local
configuration requests. It answers a request only after the request has been
received completely and passed the receive checks, and it answers each
request once. A request with a digest is answered like any other.

=================  ======================================================================================
Field              Value
=================  ======================================================================================
Fmt and Type       CplD for a successful configuration read, with Length 1. CplLk for an answer to MRdLk.
                   Cpl for every other answer, with Length 0.
Completion status  SC for a local configuration access, UR or CA as the rule that answered it says.
BCM                0
Byte Count         Memory read (MRd or MRdLk): the byte count of the whole request from Length, First
                   DW BE and Last DW BE as PCIe defines it (1 for a zero-length read). AtomicOp: the
                   size of the original value, which is the payload size for FetchAdd and Swap and
                   half of it for CAS. Every other request: 4.
Lower Address      Memory read (MRd or MRdLk): address bits 6:2 of the request with bits 1:0 from the
                   position of the lowest enabled byte in First DW BE (0 if none). Every other
                   request: 0.
Requester ID, Tag  Copied from the request, including Tag bits 9:8.
TC, Attr           Copied from the request (TC, Relaxed Ordering, No Snoop, ID-Based Ordering).
Completer ID       See the next table.
=================  ======================================================================================

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Answer
     - Completer ID
   * - Local configuration access
     - Bus, Device and Function Number of the request
   * - UR for a Type 1 request to bridge k's secondary bus with a device other than 0 and ARI Forwarding Enable clear
     - Bridge k
   * - UR or CA for a request toward closed port k
     - Bridge k
   * - CA for an access-control violation on port k
     - Bridge k
   * - Any other UR
     - Bridge of the port the request was received on

A bridge that sends a CA completion sets Signaled Target Abort in its Status
register when the requester's port lies on its primary side, and in its
Secondary Status register when it lies on its secondary side. The primary
side of the upstream bridge is port 0, and the secondary side of bridge k is
port k.

Each requester port owns one completion entry in the switch per non-posted
header credit of its ingress. A request answered by the switch keeps its
non-posted credit until its completion has left the switch or has been
dropped. A requester that accepts no completions therefore delays only the
answers to its own requests and never those to another port.

Messages
--------

================  ========================  =====================================  ================
Message           Code                      Requester ID                           Sent to
================  ========================  =====================================  ================
ERR_COR           Msg, routing 000, 0x30    Bridge that detected the error         upstream port
ERR_NONFATAL      Msg, routing 000, 0x31    Bridge that detected the error         upstream port
ERR_FATAL         Msg, routing 000, 0x33    Bridge that detected the error         upstream port
Assert_INTx       Msg, routing 100,         Upstream bridge                        upstream port
                  0x20 to 0x23 (A to D)
Deassert_INTx     Msg, routing 100,         Upstream bridge                        upstream port
                  0x24 to 0x27 (A to D)
================  ========================  =====================================  ================

Messages have Length 0, TC 0, Attr 0, Tag 0 and bytes 8 to 15 zero. The
switch's messages and MSI writes use a small pool of their own, so they never
wait for completion space.

MSI writes
----------

An MSI write of downstream bridge k is a memory write of one dword with First
DW BE 0xF and Last DW BE 0, TC 0, Attr 0, Tag 0 and Requester ID of bridge k.
Its address is {Message Upper Address, Message Address}, in the 3-dword
format when the upper address is 0 and in the 4-dword format otherwise, and
its data dword is {16'h0000, Message Data}. It is sent to the upstream port
only if Bus Master Enable is set in bridge k and in the upstream bridge.
Otherwise it is not sent and nothing is recorded.

Ordering
========

Ordering is kept per path, from one source to one egress port. The sources of
an egress are the ingress ports that can send to it and the switch itself (its
originated TLPs). TLPs from different sources have no ordering relation, and
neither do TLPs of one source toward different egress ports. On one path the
switch keeps these rules.

#. Posted TLPs leave in the order they arrived, whatever their attributes.
#. Non-posted requests leave in the order they arrived.
#. Completions leave in the order they arrived.
#. A non-posted request or a completion leaves after every posted TLP that
   arrived before it on the path, with these exceptions, which may pass:

   a. a completion with Relaxed Ordering set,
   b. a completion that the switch itself generated for a configuration
      write (forwarded completions of configuration or I/O writes cannot be
      told apart, so they do not pass),
   c. a request or completion with ID-Based Ordering set, when the IDO
      Request Enable (requests) or IDO Completion Enable (completions) of the
      bridge of its ingress port is set, past earlier posted TLPs whose
      Requester ID differs from its own ID. The own ID of a request is its
      Requester ID and that of a completion is its Completer ID. This
      exception does not apply to TLPs the switch originates.

#. A posted TLP never waits for a non-posted request or a completion. Posted
   TLPs therefore pass a non-posted request stalled on non-posted credits or a
   completion stalled on completion credits.

A non-posted request and a completion of one path have no order between them.

The generator is one source at every egress, so the rules above hold between
the TLPs it originates toward one port. They do not order the answers to
different requests. An answer leaves after its request has been received
completely, and answers to different requests can leave in any order, also
when they go to the same requester port. An
answer also has no order against TLPs that other sources send to the
requester port, including completions for the requester's later requests.
Local configuration completions are the exception, because they leave in the
order of their requests (see Configuration accesses). On the upstream port,
an answer leaves after every error message, INTx message and MSI write that
the switch built before it (rule 4), except the completion of a local
configuration write (rule 4b).
"May pass" means the switch can let the TLP pass, and a checker must accept
both orders. A checker flags only a pass that these rules forbid.

Receive checks
==============

The ingress ignores a sop beat while fc_valid or link_up is low. The later
beats of a TLP whose sop was taken are received while link_up is high, also
after fc_valid has fallen. Every TLP taken gets exactly one disposition,
decided by the first rule that applies in this list.

#. Nullified. The eop beat has nullify set, or link_up falls while the TLP is
   open. The TLP is discarded without a record and is not counted against
   credits.
#. Contained at sop. The sop beat arrives after the port's containment trigger
   (see Containment) and before the port reopens. The TLP is dropped as
   CONTAINED, and no other check is made.
#. Truncated. No beat of the open TLP arrives for more than the RX gap limit
   (in cycle t + 65 after the last beat in cycle t, if that cycle brings no
   beat of the TLP). The TLP is dropped as
   TRUNCATED, and later beats up to and including the next eop beat without
   sop are discarded without a record.
#. Malformed and overflow checks, in the order of the next table. The first
   failing check gives the reason.
#. Contained in flight. The TLP was open when the port's containment trigger
   happened. It is dropped as CONTAINED.
#. Poisoned posted write on an armed port. A memory write with EP set,
   received on a downstream port whose QPS_CTN_CTL has POISON_EN and
   POISON_ARM set, is dropped as POISONED.
#. Access control and routing, as described above.
#. At the egress, a TLP toward a closed port (see Closing a port).

=====  ================  =========  ======================================================================
Order  Check             Reason     Failing TLP
=====  ================  =========  ======================================================================
1      Framing           MALFORMED  A sop beat arrives while a TLP is open (the open TLP fails, the new one
                                    starts), the eop dwords field is 0 or above W/32, or the TLP is shorter
                                    than 3 dwords.
2      Fmt and Type      MALFORMED  The Fmt and Type pair is not one of MRd, MRdLk, MWr (3 or 4 dwords),
                                    IORd, IOWr, CfgRd0, CfgWr0, CfgRd1, CfgWr1, Msg and MsgD with routing
                                    000 to 101, Cpl, CplD, CplLk, CplDLk, FetchAdd, Swap and CAS (3 or 4
                                    dwords). TLP prefixes are not supported and fail here.
3      Credits           OVERFLOW   The TLP needs more header or data credits of its type than the
                                    credits available (CREDITS_ALLOCATED as driven on fc_adv in the cycle
                                    of its sop beat, minus CREDITS_RECEIVED).
4      Length            MALFORMED  The received dwords differ from the header dwords plus Length (for a
                                    type with data) plus 1 when TD is set.
5      Max payload       MALFORMED  The payload (Length x 4 bytes) exceeds the Max_Payload_Size of the
                                    bridge of the ingress port.
6      Byte enables      MALFORMED  A memory read or write with Length 1 and Last DW BE not 0, or with
                                    Length above 1 and First DW BE or Last DW BE equal to 0.
7      Config and I/O    MALFORMED  A configuration or I/O request with Length not 1, Last DW BE not 0 or
                                    TC not 0.
8      AtomicOp          MALFORMED  FetchAdd or Swap with Length not 1 or 2, CAS with Length not 2, 4 or
                                    8, or an address not aligned to the operand size.
9      4 KB boundary     MALFORMED  A memory request whose bytes from the address over Length dwords cross
                                    a 4 KB boundary.
=====  ================  =========  ======================================================================

Every TLP except a nullified one is counted against credits, including a TLP
that fails a check, and its credits are returned when it has been dropped.
The credit type and count come from Fmt, Type and Length in dword 0 as
received, even when the pair is not a legal one or the TLP is shorter than
3 dwords. A Type of 01010 or 01011 counts as a completion, a Type of 10rrr or
a Type of 00000 with Fmt bit 1 set counts as posted, and every other pair as
non-posted. Data credits are ceil(Length / 4) when Fmt bit 1 is set (a Length
of 0 means 1,024 dwords) and 0 otherwise. Dword 0 reads as 0 when the eop
beat of a one-beat TLP has a dwords field of 0, so such a TLP takes one
non-posted header credit.
A malformed or overflowing request is dropped and is never answered.

A TLP that is dropped gets exactly one log record, with the reason of the rule
that dropped it. A TLP is poisoned when EP is set and it has data (Fmt bit 1).
EP on a TLP without data is ignored, and the TLP is forwarded or answered
unchanged. A poisoned TLP that is not dropped is forwarded or
answered as usual, with EP unchanged, and gets one log record of reason
POISONED. A poisoned TLP that is later discarded toward a closed port gets two
records, POISONED in the log of the port that received it and PORT_CLOSED in
the log of the closed port, and a poisoned request that is answered because
its port closed gets the POISONED record and the completion. The POISONED error kind is set for every poisoned TLP that reaches
rule 6, whether or not it is dropped. A poisoned TLP also sets Detected Parity
Error in the Status register of the upstream bridge when it is received on
port 0, and in the Secondary Status register of bridge k when it is received
on port k. The switch does not check the digest's value.

Errors and logging
==================

Error kinds
-----------

Every error kind has a status bit, a mask bit and a severity in the
vendor-specific capability of one bridge. An error of a TLP belongs to the
bridge of the port that received it. SURPRISE_DOWN and STALL belong to the
bridge of the port where they happen. A TLP dropped as CONTAINED,
PORT_CLOSED or ERROR_MSG, and a UR or CA answer for a closed port, set no
error kind of their own. A poisoned TLP among them still sets POISONED as
Receive checks states.

On every error the bridge sets its Device Status bit for the severity
(Correctable, Non-Fatal or Fatal Error Detected) and, for UNSUPPORTED,
Unsupported Request Detected. These bits are set whatever the mask and the
enables are.

The bridge sends one error message of the kind's severity when the kind's
status bit changes from 0 to 1, if the kind's mask bit is clear and the
enables allow it. It sends no further message for that kind until software
has cleared the bit.

============  =====================================================================
Message       Sent only if
============  =====================================================================
ERR_COR       Correctable Error Reporting Enable is set
ERR_NONFATAL  Non-Fatal Error Reporting Enable or SERR# Enable (Command) is set
ERR_FATAL     Fatal Error Reporting Enable or SERR# Enable (Command) is set
============  =====================================================================

For the UNSUPPORTED kind, Unsupported Request Reporting Enable must also be
set. A bridge that sends ERR_NONFATAL or ERR_FATAL sets Signaled System Error
in its Status register.

Error messages from devices
---------------------------

An ERR_COR, ERR_NONFATAL or ERR_FATAL message received on downstream port k
is forwarded to the upstream port if SERR# Enable in Bridge Control of bridge
k is set, and is otherwise dropped as ERROR_MSG. Bridge k sets Received
System Error in its Secondary Status register for every ERR_NONFATAL or
ERR_FATAL received, forwarded or not. Only bridge k's enable applies, and the
upstream bridge's Bridge Control does not gate the message.

Log
---

A log record holds the reason, the source port (the port the TLP was received
on, or 7 for a TLP the switch originated) and the header. A record is written
to the log of the port that received the TLP, except that a PORT_CLOSED
record is written to the log of the closed egress port. That holds also for a
TLP that the closed egress gave up before its tail had arrived, whose record
is written when the tail arrives, and for a TLP routed toward a port that was
already closed. The SOURCE_PORT of a PORT_CLOSED record is still the port
that received the TLP, or 7 for a TLP the switch originated.

Each bridge counts its records per reason in QPS_REASON_COUNT and keeps up
to four records in a FIFO, in the order the log accepts them. A record that
finds the FIFO holding four records is not stored and increments
QPS_LOG_FULL_DROPS. The head record is
shown in QPS_LOG_INFO and QPS_LOG_HDR0 to QPS_LOG_HDR3, and writing POP in
QPS_LOG_CTL removes it (a POP on an empty FIFO does nothing). Counters
saturate at 0xFFFFFFFF. The FIFO and counters are sticky.

Containment
===========

A downstream port is contained when a trigger happens whose enable is set in
QPS_CTN_CTL. The trigger cycle T is defined per trigger.

=================================  ==============================================================  ===========================
Trigger                            Condition                                                        Cycle T
=================================  ==============================================================  ===========================
Surprise link-down (SURPRISE_EN)   link_up falls and the link-down is a surprise                   First cycle link_up is low
Poisoned posted write (POISON_EN)  Rule 6 of the receive checks drops a TLP (POISON_ARM set)       eop beat of the TLP
Receiver overflow (OVERFLOW_EN)    A TLP is dropped as OVERFLOW                                    eop beat of the TLP
Malformed TLP (MALFORMED_EN)       A TLP is dropped as MALFORMED or TRUNCATED. The TLP started by  eop beat, the sop beat that
                                   the sop beat that fails an open TLP is open at T.               fails the TLP, or the cycle
                                                                                                   the gap limit fires
Egress stall (STALL_EN)            The stall timer reaches QPS_STALL_TIMEOUT                       That cycle
=================================  ==============================================================  ===========================

A link-down is a surprise only when fc_valid, dn_link_disable and dn_hot_reset
of the port, Link Disable of the bridge and Secondary Bus Reset of the bridge
have all been steadily high (fc_valid) or low (the others) since link_up last
rose. Every other link-down closes the port with UR answers until the next
link-up and is not an error. A surprise link-down sets the SURPRISE_DOWN error
kind whether or not containment is enabled, and a disabled trigger leaves the
error kinds of the other triggers set as usual.

The stall timer of a port counts the cycles in which the port is open, at
least one fresh TLP (see Stale TLPs) is queued toward it, and no transmit
beat is accepted. It restarts from 0 whenever a transmit beat is accepted or
no fresh TLP is queued toward the port, so stale TLPs drained after a reopen
never start it. A QPS_STALL_TIMEOUT of 0 stops it, and a value above
0x00FFFFFF acts as 0x00FFFFFF. Because a TLP is queued
a few cycles after it is received, a test must allow the trigger up to 32
cycles after the timeout counted from the later of the last accepted beat and
the sop of the oldest TLP waiting for the port. A stall sets the STALL error
kind.

On a trigger, CONTAINED and the trigger's TRIGGER bit are set, and the port
closes. A surprise link-down or a stall takes effect in its cycle T. A
poisoned posted write, a receiver overflow or a malformed TLP takes effect in
cycle T + 6, because it is known only at the end of the receive checks.
Triggers that take effect in the same cycle set their TRIGGER bits together,
and the stall timer stops in the cycle a trigger takes effect. Every other
rule of this section counts from T. A trigger while
the port is already contained changes only the error status. TRIGGER keeps
its value while the port is contained and is cleared by the write that
releases the port, in the same cycle as CONTAINED, or by rst_n or a hot
reset. When a trigger wins over a release write in the same cycle, TRIGGER
shows the new trigger only.

* Receive side. Every TLP whose sop beat arrives after T is dropped as
  CONTAINED, and so is a TLP open at T (rule 5 of the receive checks). An
  egress that is forwarding such a TLP cut-through ends it with a nullified
  eop beat within 16 cycles of T.
* Transmit side. No transmit beat of the port is accepted after cycle T + 16.
  A TLP whose sop has been sent and whose eop has not been accepted by then
  ends with a nullified eop beat by T + 16. A TLP whose eop beat, with nullify
  clear, is accepted with link_up high is delivered, even after T.
* Link. dn_link_disable is asserted and dn_fc_valid is low from cycle T + 16
  at the latest, and both stay so while the port is contained.
* Queued TLPs. Every TLP toward the port that was not delivered, including the
  one ended with a nullified beat, is taken back and its credits restored.
  Posted TLPs and completions are dropped as PORT_CLOSED. Every non-posted
  request gets exactly one completion, with status CA if CPL_CA is set and
  UR otherwise. A request queued while the port was open gets CA when the
  port has been contained with CPL_CA set at any time since it closed, also
  if its completion is built after the release write. Requests that
  arrive toward the port while it is closed are answered as stated under
  Stale TLPs.
* Bound. Every completion owed for a request queued toward the port at T has
  left the switch (eop accepted) by T + 256, and one owed for a request
  arriving later has left within 256 cycles of the request's eop, provided the
  requester's port accepts it (credits and transmit ready).

Software releases the port by writing 1 to CONTAINED. The port reopens only
when it holds nothing of its last link: no TLP received from it is still held
in the switch (forwarded, queued or waiting for its answer), and every fresh
TLP queued toward it (one queued while the port was open) has been delivered,
dropped or answered. Stale TLPs queued toward the port do not hold it. HOLDING
shows that state.
The port also stays closed until its link_up and fc_limit_valid have been
seen low since it closed, whatever the trigger was, so a credit of the old
link can never be counted against the new one. The egress starts a TLP only
while link_up and fc_limit_valid are both high, and a take-back that meets a
pick in the same cycle loses (the picked TLP is then nullified or delivered).
When the port is released and holds nothing, dn_link_disable falls (unless
Link Disable is set) and dn_fc_valid rises in the same cycle, also while Link
Disable or Secondary Bus Reset holds the link off, with fc_adv at the initial
credits of the port.
The port is open again from the cycle after link_up rises. Because no TLP
becomes fresh while the port is closed, the wait is bounded by what the port
held at the close, and a stream of requests toward a closed port cannot hold
it closed. Reopen bound: dn_link_disable falls and dn_fc_valid rises within
32 cycles of the latest of these cycles: the sop of the release write's
completion (after containment), link_up and fc_limit_valid have both been
seen low since the close, Link Disable and Secondary Bus Reset of the bridge
are both clear, the last TLP received on the port has left the switch or been
dropped or answered, and the last completion owed for a fresh request toward
the port has left the switch. The bound covers the return of the last TLP's
lines and entry in its ingress, the containment unit's settling cycles and
the restart of the credit counters. A
trigger in the cycle of the release write wins, and the port stays contained.

The release write takes effect like any configuration write, so CONTAINED
reads 0 before its completion's sop beat is sent. The reopen does not wait
for that completion. dn_link_disable can fall, dn_fc_valid can rise and the
port can be open again before or after the completion of the release write
has left the switch, and a test must accept both orders.

Closing a port
--------------

A downstream port is open when link_up and fc_valid are high, it is not
contained, and it has opened after its last link-up as described under
Containment. It is closed otherwise, and CLOSED in QPS_CTN_STS shows it. A port
that closes without containment (a plain link-down, Link Disable, Secondary
Bus Reset, or a surprise link-down with SURPRISE_EN clear) has its egress
handled like that of a contained port, with three differences: its non-posted requests are answered
with UR, dn_link_disable is not asserted, and no CONTAINED bit is set. After a
link-down, dn_fc_valid falls within 16 cycles and rises again when the port
holds nothing, with the initial credits.

Stale TLPs
----------

The fate of a TLP toward a downstream port is fixed when its token is queued
at that port's egress. A TLP queued while the port is open is fresh. It is
sent while the port stays open and is dropped or answered as described above
if the port closes first. A TLP queued while the port is closed is stale for
good. It keeps the answer the port gave when it was queued (UR, or CA while the
port is contained with CPL_CA set), and when it reaches the head of its path
it is dropped as PORT_CLOSED (posted TLPs and completions) or answered with
that status (non-posted requests), also after the port has opened again. A
stale TLP never consumes partner credits, never starts the stall timer and
never reaches the new link. A stale posted TLP that is dropped counts as a
posted departure for the ordering of its path, so requests and completions
queued behind it on the same path are not held back by it. Within one path
every stale TLP precedes every fresh one, so a fresh TLP waits at most for the
stale TLPs that the egress held at the reopen. They take every second pick
while fresh TLPs are eligible, and otherwise drain at up to one per cycle.

A TLP's token is queued at each target egress between 5 and 32 cycles after
the cycle of its sop beat at the ingress (the ingress asserts the upper
bound). A TLP is fresh when the port is open throughout that window and
stale when the port is closed throughout it. When the port opens or closes
inside the window either outcome is correct, and a test must accept both.
The port opens in the cycle after link_up rises (once the reopen has
happened) and closes in the cycle after link_up falls or in the cycle a
trigger takes effect.

Interrupts
==========

INTx aggregation
----------------

Each downstream port k has four virtual wires A to D. An Assert_INTx or
Deassert_INTx message received on port k is queued on the posted path from
port k to the upstream port like any posted TLP, but it is never transmitted
upstream. It is consumed when it reaches the head of that path, without
upstream credits and without a record, so it takes effect after every posted
TLP that port k sent upstream before it and never passes them. Consuming it
sets (Assert_INTx) or clears (Deassert_INTx) the named wire of port k. Wire
i of port k (0 for A) drives upstream wire (i + k - 1) mod 4, which is the
swizzle by the bridge's device number k - 1. The bridge of port k adds its own
INTA on upstream wire (k - 1) mod 4 (see Bridge events). Each upstream wire is
the OR of everything that drives it, and on every change the switch sends
Assert_INTx or Deassert_INTx for that wire to the upstream port. Messages for
one wire alternate strictly, a wire that changes and changes back before its
message is built may send nothing, and the order between wires that change in
the same cycle is free.

The wires of port k change only when a message of port k is consumed while the
port is open. A link-down or a containment of port k clears its four wires, and
they stay clear until the port reopens. Secondary Bus Reset and Link Disable
close the port only through the link-down they cause, so they clear the wires
at that link-down, as a plain link-down does, and not when the configuration
write takes effect. Until then a message of port k consumed after that write
still sets or clears its wire.
An Assert_INTx or Deassert_INTx received on port k before the link-down or
containment that cleared its wires is ignored when it reaches the head of the
upstream posted path, whether the port is still closed or has opened again.
Otherwise an Assert_INTx queued behind stalled posted writes of a removed
drive would set a wire that no device is left to clear. Messages of port k
consumed while it is closed are ignored too. A hot
reset of the switch clears the wires of every port and the sent state of
every upstream wire, and no Deassert_INTx is sent for them.

Bridge events
-------------

A downstream bridge has two interrupt events. Data Link Layer State Changed in
Slot Status is set on every change of link_up, and is enabled by Data Link
Layer State Changed Enable and Hot-Plug Interrupt Enable. CONTAINED in
QPS_CTN_STS is enabled by INT_EN. With MSI Enable set, the bridge sends one
MSI write each time an enabled event's status bit changes from 0 to 1. With
MSI Enable clear, the bridge's own INTA is asserted while any enabled event's
status bit is set and Interrupt Disable is clear, and Interrupt Status
follows the same condition without Interrupt Disable. With MSI Enable set,
Interrupt Status reads 0. The own INTA is not
cleared by a link-down or containment. The upstream bridge has no interrupt.

Resets
======

The switch has one clock and one reset, so there is no reset of one clock
domain alone.

=======================  =========================================================================================
Event                    Behaviour
=======================  =========================================================================================
rst_n asserted           Every control output (tx_valid, tx_sop, tx_eop, tx_nullify, fc_valid, dn_link_disable,
                         dn_hot_reset) goes low at once and stays low while rst_n is low. The data outputs are
                         undefined. Receive beats are ignored. Every TLP held in the switch is discarded without a
                         record or completion.
rst_n released           Every register takes its reset value, sticky registers included. fc_valid rises on every
                         port within 128 cycles with the initial credits, and the DLLs rerun FC initialization.
                         A TLP whose sop arrives in the first cycle link_up is high is received normally.
Upstream link-down       Hot reset of the switch. From the cycle after up_link_up falls, every TLP held in the
                         switch is discarded without a record or completion, every register except the sticky
                         ones returns to its reset value, fc_valid falls on every port, and dn_hot_reset is
                         asserted on every downstream port until up_link_up is high again. fc_valid rises on
                         every port within 128 cycles of the link-down, with the initial credits.
Secondary Bus Reset      In downstream bridge k, dn_hot_reset of port k is asserted while the bit is set. The
                         port closes as after a plain link-down. In the upstream bridge, dn_hot_reset of every
                         downstream port is asserted while the bit is set. No bridge register is reset by it.
Link Disable             In downstream bridge k, dn_link_disable of port k is asserted while the bit is set.
=======================  =========================================================================================

A configuration request in progress at rst_n or at the upstream link-down may
or may not have taken effect, and it gets no completion.

An upstream link that has not yet come up after rst_n is not a hot reset. The
bridges take hardware events from the release of rst_n on, so a downstream
link that comes up before the upstream link sets Data Link Layer State
Changed, and an error or UR answer of that time sets its Device Status bits
and its error status as usual.

Concurrent events
=================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Events that meet
     - Outcome
   * - Configuration write and a TLP that uses the value it changes (bus numbers, windows, enables, Max_Payload_Size, access control)
     - As stated under Configuration accesses. Only a TLP between the write's header and its completion can see either value.
   * - Hardware sets a RW1C bit in the cycle software writes 1 to it
     - The bit stays set and counts as newly set, so an enabled error message or MSI is sent again.
   * - Two or more records for one log in the same cycle
     - Each is counted in QPS_REASON_COUNT. Their order in the FIFO is free, and when only some fit, which ones are kept is free, but QPS_LOG_FULL_DROPS counts exactly the others.
   * - POP and a new record in the same cycle
     - The POP takes effect first, so a record that arrives at a full FIFO in the POP cycle is stored.
   * - CLEAR and a new record in the same cycle
     - The record may or may not be counted after the clear.
   * - Containment trigger and a TLP mid-cut-through toward the port
     - The TLP ends with a nullified eop by T + 16 unless its eop is accepted first (see Containment).
   * - Containment trigger and a TLP being received on the port
     - The TLP gets the disposition of the first receive check that applies (nullified, TRUNCATED, MALFORMED or OVERFLOW ahead of CONTAINED), and any egress forwarding it ends it with a nullified eop.
   * - A TLP found nullified, truncated or malformed at its tail while it is forwarded cut-through
     - An egress that has started it ends it with a nullified eop, and no egress starts it afterwards. Its one record (none if nullified) gives the receive reason, never PORT_CLOSED.
   * - link_up falls in the cycle an eop beat is accepted
     - link_up is sampled in the handshake cycle, so the TLP is not delivered and is taken back as on a close.
   * - Broadcast and a downstream port closing
     - A port closed when the broadcast is routed is skipped. A port that closes while the broadcast is queued discards it. Neither gives a record.
   * - Release of CONTAINED and a new trigger in the same cycle
     - The trigger wins and the port stays contained.
   * - A TLP queued toward a closed port that reaches the head after the port opened again
     - Stale: dropped as PORT_CLOSED or answered with the status recorded when it was queued, never sent on the new link (see Stale TLPs).
   * - Reopen and a stream of requests toward the port
     - The stream does not delay the reopen. Requests queued before the port opens are stale and answered, later ones are fresh and forwarded.
   * - Peer completion toward a port contained meanwhile
     - Dropped as PORT_CLOSED in the log of the closed port.
   * - Completion the switch generated toward a requester port that has closed
     - Dropped as PORT_CLOSED with source port 7. The request keeps its credit until then.
   * - TLPs from two sources toward one egress
     - No order between them. Each path keeps its own order.
   * - Credit return and a link-down
     - Credits of the old link are lost. fc_adv starts again at the initial credits when fc_valid rises.
   * - rst_n or hot reset and any access in progress
     - The access is lost without a completion. After the reset a TLP can arrive in the first cycle link_up is high.

Outcomes and invariants
=======================

Every TLP received by the switch (sop beat taken while fc_valid and link_up
are high, and not nullified) has exactly one of these outcomes, unless rst_n
or a hot reset discards it:

* forwarded once, meaning delivered once on each port it was routed to (one
  port, or the ports of a broadcast),
* dropped with exactly one log record,
* answered with exactly one completion,
* consumed by the switch (local messages, INTx messages, and a broadcast that
  every target port discarded).

A local configuration request is answered. A poisoned TLP that is forwarded
or answered also gets its POISONED record. A TLP that an egress ends with a
nullified eop has not been forwarded there, and it gets its outcome from the
rule that stopped it: a record or a completion. The switch never sends a TLP
again after it has ended it with a nullified eop.

The four invariants hold in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Invariant
     - How you observe it
   * - Every TLP has one outcome
     - The outcome list above, checked by the scoreboard and by the log counters.
   * - No forbidden pass
     - The ordering rules, checked per path at every egress.
   * - Consumed credits never exceed advertised credits
     - At each sop, the TLP fits the partner's CREDIT_LIMIT by the credit formula, counting every TLP started and not nullified.
   * - Free plus allocated lines equal 1,024
     - FREE_LINES plus ALLOC_LINES in QPS_BUF_STATUS is 1,024 in every read, and ALLOC_LINES is 0 when the switch is idle.

Figures
=======

======================================  =======================================================================  ============
Figure                                  Condition                                                                Target
======================================  =======================================================================  ============
Upstream egress throughput              Storage build, four drives each returning 512-byte completions to        >= 48 bytes
                                        4 KB reads, counted over 20,000 cycles at the upstream egress            per cycle
Idle cut-through latency                From the cycle of the sop beat at an ingress to the cycle the first      <= 32 cycles
                                        transmit beat is valid, every port pair, any TLP up to 512 bytes of
                                        payload with a 4-dword header and a digest, idle switch, both
                                        links at Gen5 and full width, receive beats back to back or at
                                        the link rate
Clock                                   ASAP7 slow corner                                                        575 MHz
======================================  =======================================================================  ============

For the throughput figure, the upstream DLL model accepts TLPs at the Gen5 x8
line rate of 438 bits per cycle. It holds a balance that gains 438 bits per
cycle up to 4,380 bits, loses 8 x (TLP bytes + 8) bits at each accepted eop
(8 bytes of framing per TLP), and keeps up_tx_ready high while the balance is
not negative. The drive models run at Gen5 x4 with the credit round trip
given under Flow control, and the host model keeps enough 4 KB reads
outstanding to every drive. TLP bytes are header, payload and digest. The
20,000-cycle window starts 1,000 cycles after the first completion's sop beat
at the upstream port.

A TLP whose source link is slower than its egress link (negotiated speed
times width) starts only when its remaining beats can arrive in time, so
transmit valid stays high from sop to eop while the source keeps its own
rate. The containment bounds given under Containment are also figures that
the tests measure.
