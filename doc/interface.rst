=====================================
Edgerton-PMC interface specification
=====================================

Edgerton-PMC is a pooled-memory controller. Up to eight hosts reach a shared DRAM pool through their own ports, and the pool serves them through up to four AXI4 memory channels with 512-bit data. Each host translates its addresses through its own extent map, which gives it 1 GB extents of the pool with read and write rights. Requests wait in per-host, per-channel queues in front of one arbiter per channel, where weighted shares, minimum and maximum rates and tracker reservations apply. Accesses to one line reach memory in commit order. Hosts can also cache lines of coherent extents, and a snoop filter per channel keeps their copies coherent with back-invalidation snoops. A host that breaks the port protocol is isolated from the others and can be restarted alone. Configuration, extent commands, status and counters are reached over APB4.

The block has one clock (``clk``, 360 MHz target) and one asynchronous active-low reset (``rst_n``), which is synchronized inside the block. Times are given in cycles of ``clk``. Register offsets, fields and codes are also given in the C header ``include/edg_regs.h``.

Builds
======

The builds are parameter sets of the top level ``edg_top``, whose parameter defaults are those of the large build.

============  =====  =====  ======  ===================================================
Parameter     Large  Small  Formal  Meaning
============  =====  =====  ======  ===================================================
NUM_HOSTS     8      2      2       host ports
NUM_CHANNELS  4      1      2       AXI4 memory channels
TRACKERS      192    64     4       tracker entries (AXI IDs) per channel
LOG_RECORDS   8192   2048   512     trace records per channel ring
COHERENT      1      1      1       snoop filter present, see Builds without the filter
FILTER_SETS   1024   256    2       snoop filter sets per channel
FILTER_WAYS   8      4      2       snoop filter ways per set
============  =====  =====  ======  ===================================================

The following sizes are the same in every build.

=============================================  ==================================================
Item                                           Value
=============================================  ==================================================
Header slots per host and channel              32 (read share 16, write share 16, one FIFO)
Write-data slots per host and channel          16
Owner slots per host and channel               2, in the write-data bank, outside the credit rule
Victim buffer slots per host and channel       2
Response staging entries per channel and host  4
Requests outstanding per host                  128
Tags per host                                  256 (8-bit tag)
Response credits held by the pool per host     128
Extent map entries per host                    4096
Time base                                      48 bits
Commit sequence number                         24 bits
=============================================  ==================================================

The write-data slots equal the write share, so every write credit is backed by a slot in each channel. The shares are 16 rather than 8 because a host that spreads random addresses over four channels keeps only a few requests queued per channel under the credit rule, and with shares of 8 its channel queues often ran empty, so it lost deficit round-robin turns and missed its weighted share by up to 4%. A staging credit takes four cycles to return, so each (channel, host) pair has four staging entries, which lets it move one response per cycle. Two entries would cap a pair at half a response per cycle.

The formal build exists for proofs. FILTER_SETS and FILTER_WAYS are powers of two of at least 2, and a channel's filter holds FILTER_SETS x FILTER_WAYS lines, 8192 in the large build, 1024 in the small build and 4 in the formal build. The channel selection width is k = log2(NUM_CHANNELS), so k is 2 in the large build, 0 in the small build and 1 in the formal build.

Ports
=====

Every host port signal is a vector over the hosts (index h), and every memory signal a vector over the channels (index c). The tables give the width of one element.

Clock, reset and interrupt
--------------------------

==========  ===  =====  ==============================
Port        Dir  Width  Description
==========  ===  =====  ==============================
clk         in   1      clock
rst_n       in   1      asynchronous reset, active low
pool_irq_o  out  1      interrupt, active high, level
==========  ===  =====  ==============================

Host ports
----------

==========================  ===  =====  ==============================================================
Port                        Dir  Width  Description
==========================  ===  =====  ==============================================================
host_pool_req_valid_i       in   1      request or answer message present
host_pool_req_opcode_i      in   4      request or answer opcode
host_pool_req_tag_i         in   8      request tag
host_pool_req_line_i        in   36     host line address (64-byte lines)
host_pool_req_mask_i        in   64     byte mask, WRM only, bit i enables byte i
host_pool_req_data_i        in   512    line of WR, WRM, WB and SNP_DATA_ACK, byte i in bits [8i+7:8i]
host_pool_req_poison_i      in   1      poison of that line
host_pool_req_snoop_id_i    in   10     snoop ID, answers only
pool_host_read_credit_o     out  1      one read credit (RD, RDS, RDO or EVC)
pool_host_write_credit_o    out  1      one write credit (WR, WRM or WB)
pool_host_rsp_valid_o       out  1      response or snoop message present
pool_host_rsp_opcode_o      out  3      response or snoop opcode
pool_host_rsp_tag_o         out  8      tag of the request answered, responses only
pool_host_rsp_data_o        out  512    read data, DATA only
pool_host_rsp_poison_o      out  1      read data is poisoned, DATA only
pool_host_rsp_error_o       out  3      error code, ERR only
pool_host_rsp_line_o        out  36     host line address, snoops only
pool_host_rsp_snoop_id_o    out  10     snoop ID, snoops only
pool_host_rsp_load_class_o  out  2      load class of the host
host_pool_rsp_credit_i      in   1      one response credit from the host
host_pool_link_up_i         in   1      the host link is up
pool_host_active_o          out  1      the port is active, see Port activation
==========================  ===  =====  ==============================================================

Memory channels
---------------

Each channel is an AXI4 master. AXI4 signals not listed (AxLOCK, AxCACHE, AxPROT, AxQOS and AxREGION) are not present, and the slave must take their default values.

==================  ===  =====  =================================
Port                Dir  Width  Description
==================  ===  =====  =================================
pool_mem_awvalid_o  out  1      write address valid
mem_pool_awready_i  in   1      write address ready
pool_mem_awid_o     out  8      tracker entry
pool_mem_awaddr_o   out  42     channel line x 64
pool_mem_awlen_o    out  8      always 0
pool_mem_awsize_o   out  3      always 6 (64 bytes)
pool_mem_awburst_o  out  2      always INCR (1)
pool_mem_wvalid_o   out  1      write data valid
mem_pool_wready_i   in   1      write data ready
pool_mem_wdata_o    out  512    write data
pool_mem_wstrb_o    out  64     the mask for WRM, else all ones
pool_mem_wlast_o    out  1      always 1
pool_mem_wuser_o    out  1      write poison
mem_pool_bvalid_i   in   1      write response valid
pool_mem_bready_o   out  1      high once out of reset, see Reset
mem_pool_bid_i      in   8      write response ID
mem_pool_bresp_i    in   2      write response
pool_mem_arvalid_o  out  1      read address valid
mem_pool_arready_i  in   1      read address ready
pool_mem_arid_o     out  8      tracker entry
pool_mem_araddr_o   out  42     channel line x 64
pool_mem_arlen_o    out  8      always 0
pool_mem_arsize_o   out  3      always 6
pool_mem_arburst_o  out  2      always INCR (1)
mem_pool_rvalid_i   in   1      read data valid
pool_mem_rready_o   out  1      high once out of reset, see Reset
mem_pool_rid_i      in   8      read data ID
mem_pool_rdata_i    in   512    read data
mem_pool_rresp_i    in   2      read response
mem_pool_rlast_i    in   1      ignored, every read is one beat
mem_pool_ruser_i    in   1      read data is poisoned
==================  ===  =====  =================================

APB
---

=============  ===  =====  ======================================
Port           Dir  Width  Description
=============  ===  =====  ======================================
apb_psel_i     in   1      select
apb_penable_i  in   1      access phase
apb_pwrite_i   in   1      write
apb_paddr_i    in   16     byte address, bits [1:0] must be zero
apb_pwdata_i   in   32     write data
apb_pstrb_i    in   4      byte strobes, see Registers
apb_pprot_i    in   3      ignored
apb_prdata_o   out  32     read data
apb_pready_o   out  1      high in the access phase, see Reset
apb_pslverr_o  out  1      access to an unmapped address
=============  ===  =====  ======================================

Host port protocol
==================

A host port carries at most one message per cycle in each direction. Toward the pool a message is a request or an answer to a snoop, and toward the host it is a response or a snoop. Request credits flow from the pool to the host and response credits from the host to the pool, each as single-cycle pulses worth one credit.

Requests
--------

A message is present when ``host_pool_req_valid_i`` is high. Fields other than valid are ignored while valid is low, and fields that the opcode does not use are ignored.

======  ====  ======  =============================  ==============================================  ============
Opcode  Code  Credit  Fields used                    Memory access                                   Response
======  ====  ======  =============================  ==============================================  ============
RD      0     read    tag, line                      one AXI read                                    DATA, or ERR
WR      1     write   tag, line, data, poison        one AXI write, every byte                       CMP, or ERR
WRM     2     write   tag, line, mask, data, poison  one AXI write, bytes enabled by the mask        CMP, or ERR
RDS     3     read    tag, line                      one AXI read                                    DATA, or ERR
RDO     4     read    tag, line                      one AXI read                                    DATA, or ERR
WB      5     write   tag, line, data, poison        one AXI write, every byte, only from the owner  CMP, or ERR
EVC     6     read    tag, line                      none                                            CMP, or ERR
======  ====  ======  =============================  ==============================================  ============

RDS reads a line for a shared copy, RDO reads it for ownership, WB gives an owned line back and EVC reports a dropped copy. These four are accepted on coherent extents only. On a coherent extent every request may also snoop other hosts and write an owner's line back before its own access, as given under Coherent sharing.

Answers to snoops use the same lane.

============  ====  ======  ======================  =======================================
Opcode        Code  Credit  Fields used             Meaning
============  ====  ======  ======================  =======================================
SNP_ACK       8     none    snoop ID                answer without data
SNP_DATA_ACK  9     none    snoop ID, data, poison  answer with the line and its poison bit
============  ====  ======  ======================  =======================================

Codes 7 and 10 to 15 are unknown opcodes, which make the host fatal. An answer takes no tag, gets no response and is never refused. A write with poison set stores the line poisoned (WUSER is 1). A WRM with an all-zero mask is a valid request, reaches memory with WSTRB zero and is answered with CMP.

Responses
---------

========  ====  =============================  =========================================================
Opcode    Code  Fields used                    Meaning
========  ====  =============================  =========================================================
DATA      0     tag, data, poison, load class  read data of RD, RDS or RDO, poison set when RUSER was 1
CMP       1     tag, load class                WR, WRM, WB or EVC has completed, at memory when it wrote
ERR       2     tag, error, load class         the request failed with the error code
SNP_INV   4     line, snoop ID, load class     snoop, drop the line
SNP_DATA  5     line, snoop ID, load class     snoop, keep at most a shared copy
========  ====  =============================  =========================================================

================  ====  ==================================================================  ===============
Error             Code  Cause                                                               Memory accessed
================  ====  ==================================================================  ===============
ERR_UNMAPPED      1     the map entry at the extent index is not valid, see Address decode  no
ERR_NO_RIGHT      2     the entry lacks a right that the opcode needs, see Address decode   no
ERR_TRACE         3     the pool extent is inside the trace region                          no
ERR_SLVERR        4     the memory answered SLVERR on R or B                                yes
ERR_DECERR        5     the memory answered DECERR on R or B                                yes
ERR_NOT_COHERENT  6     RDS, RDO, WB or EVC whose valid entry is not coherent               no
================  ====  ==================================================================  ===============

Fields that the opcode does not use carry no meaning and must be ignored by the host. Response opcodes 3, 6 and 7 are never sent. Every response and every snoop carries the load class of its host, described under Quality of service. Responses to one host come in any order, whatever their channels and opcodes, except that on a line of a coherent extent responses and snoops follow the commit order (see Snoops and answers).

Credits
-------

A request spends one credit of its kind: RD, RDS, RDO and EVC a read credit, WR, WRM and WB a write credit. Answers spend no credit. The pool returns at most one read credit and one write credit per cycle. The numbers below are kept by the pool per host.

* held read and held write: credits returned to the host and not yet spent.
* in ingress: requests of that kind captured and not yet enqueued or rejected by the decode check (the lookup skid and stages I1 to I4).
* queued reads on channel c: read headers in the host's queue for channel c.
* slots in use on channel c: write-data slots of the host on channel c, taken at enqueue and freed when the tracker reads the data for its W beat, or, for a WB that does not write, when its CMP moves to staging.

A read credit is returned in a cycle only while both hold:

* held read + reads in ingress + max over c of queued reads on c < 16
* held read < read allowance

A write credit is returned in a cycle only while both hold:

* held write + writes in ingress + max over c of slots in use on c < 16
* held write < write allowance

The allowances are the fields of the host CREDITS register (1 to 16 each, reset 16). The rule is evaluated in the cycle before the pulse. In that evaluation a credit counts as held from the cycle of its pulse through the cycle of the request that spends it, which counts as in ingress from the next cycle. A request in the same cycle as its credit pulse may already spend it. The rule reserves a header slot or a data slot in every channel queue for each credit held and each request in ingress, so a credited request always finds room in its own channel whatever its address. Reads and writes have separate shares of 16 headers each in the one header FIFO, and credits of each kind are returned only against their own share. Admission of one kind therefore never depends on traffic of the other, which replay relies on.

Because the room is reserved in every channel, the fullest queue of a host sets the pace of its credits. A host that sends one read per cycle has about five reads held or in ingress, so its credits stop whenever one of its queues holds about 11 reads. It then sends at about four times the rate at which that channel grants it, with random addresses, while its other queues can run empty and lose their deficit round-robin turns. The hosts' share account covers the pool, so the host makes up those grants on the channels where it has heads (see Share account).

Response credits arrive as pulses on ``host_pool_rsp_credit_i``, and a credit pulsed in cycle t may be spent from cycle t+1. A response or a snoop is sent only while the pool holds a response credit, and spends one. The pool holds at most 128. A pulse in a cycle that starts with 128 credits held is a response credit overflow, even if a response leaves in that cycle, and makes the host fatal.

Tags and outstanding requests
-----------------------------

A tag is busy from the cycle after its request is at the port up to the cycle before its response leaves the port, so a request in the same cycle as that response may already reuse it. A request with a busy tag makes the host fatal. The outstanding count, and STATUS.outstanding, follow the busy tags one cycle late. It is at most 128, and a request that would make it 129 makes the host fatal. A discarded message (see Fatal conditions) takes no tag. Answers and snoops carry no tag and are not counted as outstanding.

Port activation
---------------

``pool_host_active_o`` is high only while all of these hold: the block is out of reset, the extent map clear has finished, the link-up input is high and the port is not fatal. It is a registered output, so it follows these conditions one cycle late.

When active rises, both sides start from zero. The pool holds no response credit and the host holds no request credit. The pool then returns request credits under the credit rule, the first no earlier than the cycle in which active is first high, and the host must advertise its response credits afresh. The host must not send a request before it holds a credit of that kind.

While active is low, the pool ignores request messages and response credit pulses, which therefore never make the host fatal, returns no credits and sends no responses. When active falls the host must drop every credit it holds, every outstanding tag, every snoop it has not answered and every line of a coherent extent that it holds (see Fatal hosts).

Address decode
==============

The host line address (36 bits) is split into an extent index (bits [35:24]) and an offset (bits [23:0]). The index selects one entry of the host map, which holds a valid bit, a read right, a write right, a coherent bit and a 12-bit pool extent (16 bits, two entries per map word). The map is read once per request, with the lookup issued at I1.

The checks are made in this order, and the first that fails decides the error:

#. The entry is not valid, except for a WB or EVC whose entry is releasing (see Coherent extents): ERR 1.
#. RDS, RDO, WB or EVC whose entry is not coherent: ERR 6.
#. RD, RDS or EVC without the read right, WR, WRM or WB without the write right, or RDO without both rights: ERR 2.
#. TRACE_BASE is not zero and the pool extent is at least TRACE_BASE: ERR 3.

A request that fails never reaches memory. Its ERR is queued in the host error queue (128 entries, which never fills) and its share slot is freed at once.

A request that passes is placed in the queue of its channel, marked coherent when its entry is. With p the pool line and k the channel selection width:

* pool line p = {pool extent, offset}, 36 bits
* channel c = p[k-1:0] xor p[12+k-1:12] xor p[24+k-1:24] (0 when k is 0)
* channel line = p >> k
* AXI address = channel line << 6 (the top k bits of the 42-bit address are zero)

The mapping from the pool line to channel and channel line is one to one. For example, in the large build, host line 0x001000005 with entry 1 mapped to pool extent 0x003 gives pool line 0x003000005, channel 2 (01 xor 00 xor 11), channel line 0x000C00001 and AXI address 0x000_3000_0040.

Extents
=======

Software changes the maps with extent commands. EXT_OWNERS holds the owner set (bit h for host h, bits at or above NUM_HOSTS ignored) and EXT_ENTRY the host extent index, the pool extent, the rights and the coherent flag. A write to EXT_CMD starts a command with the values these registers hold at that write. Commands run one at a time.

=======  ====  ===================================================  ===================================================================================================================================================
Command  Code  Refused with status                                  Effect
=======  ====  ===================================================  ===================================================================================================================================================
add      1     NOT_READY, NO_OWNER, BUSY_MAP, COHERENT_BUSY, TRACE  writes the entry {valid, read, write, coherent, pool extent} at the index of every owner in one cycle, and for a coherent add the reverse map entry
release  2     NOT_READY, NO_OWNER, NOT_VALID, COHERENT_BUSY        clears the entry at the index of every owner and flips the owners' epochs in one cycle, then drains, see Coherent extents for a coherent entry
=======  ====  ===================================================  ===================================================================================================================================================

=============  ====  =============================================================================================================
Status         Code  Condition
=============  ====  =============================================================================================================
OK             0     the command completed
BUSY_MAP       1     add, some owner already holds a valid entry at the index
TRACE          2     add, TRACE_BASE is not zero and the pool extent is at least TRACE_BASE
NOT_VALID      3     release, some owner holds no valid entry at the index
NO_OWNER       4     the owner set is empty
NOT_READY      5     a command is busy or the map clear has not finished
COHERENT_BUSY  6     add or release against the rules for coherent mappings, see Coherent extents
=============  ====  =============================================================================================================

When several refusals apply, the first in the order NOT_READY, NO_OWNER, BUSY_MAP or NOT_VALID, COHERENT_BUSY, TRACE is reported. TRACE is judged against the active TRACE_BASE in the cycle after the EXT_CMD write. A refused command changes no map. Rights and pool extent are not checked by a release. An add checks the reverse map, which holds only coherent mappings, so software may share a non-coherent pool extent between hosts or map it at two indices of one host.

EXT_STATUS.busy is set by the command write. For an add it stays set until the map write, and for a release until its last drain completes. When the command ends, busy clears, done is set, EXT_STATUS.code shows the outcome and IRQ EXTENT_DONE is raised. A refused command ends the same way without a map write, and raises EXTENT_DONE too. A command written while another is busy is refused with NOT_READY without disturbing the running command. EXT_STATUS then shows busy and done set together with NOT_READY, and IRQ EXTENT_DONE is raised. The running command later reports its own outcome. When the running command ends in the cycle in which the refusal is taken, the cycle after the EXT_CMD write, EXT_STATUS instead shows busy clear, done set and NOT_READY, and EXTENT_DONE is raised once. The running command's map change still takes effect, but its outcome is not shown, because software waits on the later command. A command write clears done until that command ends or is refused.

The map write is made no earlier than the fifth cycle after the access phase of the EXT_CMD write, and done is set in the cycle after the write for an add. A release tests its drain from the second cycle after its write.

A map write waits until the lookup skid of every owner is empty. While a write is pending, an owner whose skid is occupied returns no request credits, so the wait is at most the owner's credit count in cycles.

Release drain
-------------

Each host has a one-bit epoch and two in-flight counters, one per epoch value. A request is counted up in the epoch current in the cycle of its map lookup (I1), and counted down when it is rejected by the decode check or when it completes. A request completes at its last R or B handshake, or, when it makes no memory access, as its response moves to staging. The release flips the epoch of every owner in the cycle of its map write, so a request that read the old entry is counted in the old epoch. The release completes when the old-epoch counter of every owner is zero. After completion no memory access under the old mapping is made.

Note that the old-epoch counter holds every earlier request of the owner, to any extent, so a release waits for all traffic of its owners that read the map before the release. A host that withholds response credits cannot hold a release for longer than the response timeout, because its responses are then dropped and its tracker entries freed (see Fatal conditions).

Commands racing requests
------------------------

A request sees the map as it was before the command's map write when it is at the port no later than the third cycle after the access phase of the EXT_CMD write, or the fifth for a coherent release (see Coherent extents). A request sees the map as the command left it when it is at the port in or after the setup phase of an EXT_STATUS read, made after the EXT_CMD write, that returns busy clear and done set. A request at the port in between may see either. A coherent release makes two map writes, so a request in that window may see the entry valid, releasing or cleared, and the requests of one host see these states in that order. A verifier must accept any of these outcomes in that window, and no other.

Ordering
========

The commit point of a request is its grant by the arbiter of its channel. The table lists where requests can meet and what is guaranteed there.

=============================================================  ===================================================================================================================================================================================================================
Where requests meet                                            Outcome
=============================================================  ===================================================================================================================================================================================================================
one host, two requests to one line                             commit and reach memory in arrival order (one FIFO per host and channel)
one host, a read then a write to one line                      the read returns the data before the write, the write then applies
one host, a write then a read to one line                      the read returns the write's data
two hosts, one line, same cycle                                the channel grants them in some order, which is free, and memory sees exactly that order
read after another host's write to one line                    the read returns the write's data if the write committed first, which is certain when the read is sent after the write's CMP was received, otherwise either value is allowed and memory order decides
masked writes to one line                                      each applies its mask in commit order, bytes outside a mask keep their previous value
any commands to one line on AXI                                presented on AR or AW in commit order, each only after every earlier-committed command to that line has completed (R or B handshake), reads behind reads included
different lines                                                free order at memory
responses to one host                                          free order, except on a line of a coherent extent (below)
a tracker entry (AXI ID)                                       reused only after its entry was freed, so no two outstanding AXI commands of a channel share an ID
a tag                                                          busy up to the cycle before its response leaves, a request with a busy tag is fatal
a request and an extent command                                see Commands racing requests
a request and a configuration commit                           see Registers, requests already captured are not affected
a response credit pulse and a response in one cycle            both count, and the overflow check uses the count held at the start of the cycle
an APB clear and a hardware event on one register bit          the event wins: an IRQ_STATUS bit set and cleared in one cycle stays set, an error logged in the cycle ERR_LOG is written stays logged
coherent requests of two hosts to one line                     committed in grant order, which is free, each with the outcome of the line's state left by the commits before it (see Outcomes)
a commit and the snoops it needs                               its snoops become ready once it has no predecessor on the line or has been woken, and its own access issues after every answer and after the B of every earlier command of the commit
a commit and its successor on one line                         the successor is woken as on a non-coherent line, when the commit's response joins its host's ready list, so one host's staging never holds another host's line
a write-back answered with SLVERR or DECERR                    a poison write of the line follows it, ahead of the commit's own access, so later readers see poison
responses and snoops to one host for one line                  leave the port in the commit order of their entries, because each (channel, host) pair keeps its responses and snoops in the order they became ready
responses and snoops to one host for different lines           free order, on one channel as well
two snoops to one host for one line                            never outstanding together, the later leaves after the earlier was answered
a snoop and a request of the snooped host to its line          the request waits behind the snooping entry, so the host answers without waiting for it
a WB and another host's request that snoops the line           free order: a WB first writes and the host is not snooped, otherwise the host answers from the WB's data, which the snooping entry writes back, or discards for a WR, and the WB ends with CMP and no memory access
an EVC and another host's request that snoops the line         free order: an EVC first removes the host, otherwise the host answers the snoop and the EVC then takes its outcome from the state that the snoop left
an RDS or RDO by the line's owner                              no snoop, the line stays owned, and the DATA is memory's, without the owner's unwritten changes
an RDO by a holder of a shared line                            upgrade: the other holders are invalidated and DATA is returned
a WR or WRM and a line owned by another host                   the owner is snooped, WR discards its line and WRM writes it back before the masked write
an eviction and a request to its line                          free order: a request first updates the line in the victim buffer, which is still evicted, and an eviction first makes the request miss and wait for the eviction to complete
a miss into a full set and a request to the victim line        the request finds the victim in the victim buffer, also when it commits in the next cycle
victims of one channel                                         committed for eviction in the order they were made
owner slots of one host on one channel                         given in commit order to snoops that expect data, so at most two such snoops are outstanding or staged per host and channel, and a snoop without data waits only for its commit's predecessor
victim slots of one host on one channel                        a host's RDS and RDO heads wait only for its own two slots, each judged at the pick and held until the eviction of its victim has completed
a walk and commits on one channel                              share the lookup, each walk step applied between two commits, the walk at least every other cycle
two walks on one channel                                       one at a time, in the order in which they become ready
a fatal host's requests and its walk                           the walk starts after every request of the host at the port before its fatal cycle has committed or been rejected by decode
a snoop and the fatal cycle of its host                        the snoop counts as answered, an owner's answer as a lost line (see Fatal hosts)
a fatal owner's WB and a commit that counted its line as lost  the WB writes nothing when it commits after that commit, and the line stays poisoned
a coherent release and requests                                WB and EVC pass in the releasing state and every other opcode gets ERR 1, and the entries are cleared after every line of the extent has been evicted
a coherent release and replay                                  the release walk waits until the replay has ended, and a replay start is refused while the release runs
a restart and the lines of its host                            a restart written while STATUS.clearing is set is ignored
a capture or replay start and the filters                      every filter is emptied before the first logged commit or replayed record of its channel
a snoop ID                                                     reused only after its entry was freed, and at most one snoop per ID and host is outstanding
a snoop and a response                                         each spends one response credit and one staging entry, and both count for RSP_TIMEOUT
a request and an answer of one host                            at most one message per cycle on the request lane, answers are never refused
=============================================================  ===================================================================================================================================================================================================================

The rows from coherent requests on concern lines of coherent extents. At the formal build's sizes the rows on commands to one line on AXI, on tracker entries and on tags are proved for every input sequence, together with the answer of every accepted request exactly once with its own tag.

No data is forwarded between requests. A read after a write to the same line waits for the write's B. Each read returns the latest write committed to its line before it, and memory poison follows the same order. On a coherent extent a read returns the owner's line when another host owned the line at its commit, because that line is written back before the read.

Poison is kept per line by the memory, and the testbench memory model keeps it as follows. A write beat with every strobe set sets the line's poison to WUSER. A beat with some strobe clear sets the poison when WUSER is 1 and otherwise leaves it unchanged, because a partial write cannot repair the bytes it does not write. A WR therefore sets the poison to its poison bit, and so do a WB, a write-back of an owner's line and a WRM with an all-ones mask. A poison write (see Outcomes) sets it. A read of a poisoned line returns DATA with poison set.

Memory side
===========

Every command is a single 64-byte beat with the tracker entry as ID: length 0, size 6, burst INCR, address channel line << 6. WSTRB is the host mask for WRM and all ones for every other write, WLAST is 1 and WUSER is the poison bit. A request on a coherent extent can make up to three commands, an owner's write-back, a poison write when that write-back failed (see Outcomes) and then its own access, and each is issued only after the B of the one before, so an ID is never used by two commands at once. Each channel has one command stream, so the AR and AW handshakes of a channel occur in issue order, at most one per cycle. W beats follow AW order, and a write's W is never presented before the cycle of its AW. RREADY and BREADY are high from the second cycle out of reset.

An R or B completes its entry at memory. RRESP or BRESP SLVERR gives ERR 4 and DECERR gives ERR 5, for reads and writes alike, and both raise IRQ MEM_ERROR. EXOKAY is taken as OKAY. An R with RUSER 1 and an OKAY response gives DATA with poison set. RLAST is ignored. An R or B whose ID has no outstanding command is a protocol violation by the slave, and the behaviour is then undefined.

Issue order depends on the mode:

* Live mode. A command whose line has no earlier uncompleted command issues in commit order. A command that waited on its line is woken in the second cycle after its predecessor's last R or B handshake, on coherent extents as well (see Snoops and answers), and is offered for issue the cycle after that, ahead of new commands, except that a ready new command takes its turn after four woken commands in a row. Commands to different lines may therefore pass each other.
* Capture and replay. Commands issue strictly in commit order, and a queue head whose channel line is in flight on its channel is not eligible, so a committed command never waits on its line in the issue queue and a host repeating one line delays only its own requests. See Trace capture and replay for when these rules hold.

Quality of service
==================

Rate buckets
------------

Rates are unsigned 4.16 fixed point in lines per cycle (0x10000 is one line per cycle), so a bucket adds its rate every cycle and needs no divide. Depths are in lines. Levels are signed, because grants are debited after they are made.

Each host has a max bucket. Each cycle its level becomes min(level + MAX_RATE, MAX_DEPTH lines) minus one line per grant being debited that cycle, but not less than -65536 lines. Grants of the host on every channel are debited. The host is max-ok while its level is at least one line.

Each host has one min bucket per channel c. Its level becomes min(level + MIN_RATE[c], MIN_DEPTH lines) minus one line per grant of the host on channel c being debited, second-class grants included, but not less than -4 lines. The host is min-ok on channel c while MIN_RATE[c] is not zero and the level is at least one line. Buckets per channel keep a reservation concentrated on one channel protected. Software keeps the sum of the min rates on each channel below one line per cycle. The floor of a min bucket covers the picks made before a debit is seen (see below), also where a COMMIT lowers MIN_DEPTH meanwhile, so first-class overdraw is repaid, while second-class service beyond the minimum is not carried as a debt that would keep the host second class later. With MIN_DEPTH at least 1, a host whose last pick on channel c was in cycle t is min-ok there for every pick from cycle t + 4 + ceil(5 x 0x10000 / MIN_RATE[c]) on. The floor of a max bucket is never reached, because max-ok stops the host's grants within the pick pipeline, and it only keeps the level in range.

Every bucket is loaded with its depth in the first cycle out of reset, so buckets start full. A depth of 0 keeps the flag low. A grant picked in cycle t is subtracted from the levels at the end of cycle t+2, and picks before cycle t+4 do not see it. A max-ok flag backed by one line can therefore let through four picks on every channel, and a host can be first class on a channel for up to three grants beyond its min bucket. Over any window of W cycles a host is granted at most MAX_DEPTH + MAX_RATE x W / 0x10000 + 4 x NUM_CHANNELS - 1 lines.

Arbitration
-----------

Each channel grants at most one request per cycle. The pick in cycle t uses flags registered at the end of cycle t-1, except for the tracker entry and the victim slot, which are judged in cycle t. A host is a candidate on channel c in cycle t when all of these hold:

* its queue for c had a head in cycle t-1, and that head was not popped in t-1 or had a second entry behind it
* it was max-ok in cycle t-1
* the channel issue backlog was short in cycle t-1 (internal, no register)
* it was min-ok on c in cycle t-1, or the second-class in-flight count on c after the pick and completions of cycle t-1 was below INFLIGHT_LIMIT
* it may take a tracker entry on c in cycle t (see Trackers)
* for an RDS or RDO head on a coherent extent, its host has a victim slot on c that no earlier pick has reserved (see Evictions)
* for a head on a coherent extent while a walk runs on c, no coherent head and no eviction was granted on c in cycle t-1 (see Walk)

A candidate that was min-ok on c is first class there, and the others are second class. First-class candidates are served round robin by index, starting one past the last first-class grant, ahead of every second-class candidate. First-class grants do not touch the share account or the deficit state below, so a host receives its minimum rate and a weighted share of what remains. The eviction requester (requester NUM_HOSTS + 1, see Evictions) is always first class when it is a candidate. Queue heads are prefetched, so one host can be granted in consecutive cycles.

Second-class candidates are served in two tiers. Requesters that are owed (see Share account) are served first, except for a host whose head is an RDS or RDO on a coherent extent. Among the owed candidates, those that are satisfied go ahead of the others: the owed round picks among the satisfied ones when there are any, and among all owed candidates otherwise, round robin by index with one pointer, starting one past the last owed grant (at requester 0 after reset). A host that takes less than its weight's fraction because its own ceiling holds it needs every grant without delay, since each cycle that its head waits lengthens its round trip. Such a head is left to the deficit rounds, because a host held by its own victim slots takes less than its share and would otherwise take each freed slot ahead of the other hosts. The owed tier is paused after 8 owed grants on c with no deficit-round grant between them (first-class grants do not count), and resumes after the next deficit-round grant (a weight-0 grant of step 4 included), so that those heads are granted in bounded time. Owed grants do not touch the deficit state. In a cycle without a first-class or an owed grant the channel serves every second-class candidate, owed or not, by deficit round robin. The requesters are the hosts by index, followed by the log requester (requester NUM_HOSTS). Each requester r has a deficit D[r] and a weight W[r] (WEIGHT, or LOG_WEIGHT for the log requester, read in the cycle of the pick), and the channel keeps a turn pointer P and a turn flag, which reset to requester 0 and no turn. The channel proceeds as follows:

#. If some second-class candidate has a non-zero weight, the grant goes to the first such candidate g at or after P in cyclic index order.
#. If a turn is running, g is P and D[g] is not zero, the turn goes on and D[g] falls by one. Otherwise g starts a turn and D[g] becomes min(D[g] + W[g], 2 x W[g] - 1) - 1.
#. If D[g] is now zero, the turn ends and P moves to g + 1. Otherwise P is set to g and the turn is running.
#. If no second-class candidate has a non-zero weight, the candidates with weight 0 are served round robin, one grant each, starting one past the last such grant.

A turn whose holder is not a candidate when the deficit rounds grant another requester ends there, and the holder keeps its deficit. A requester's deficit is cleared in every cycle in which it has no head (the log requester, no request), and a turn that it holds then ends with P moved to the next requester, so that first-class or owed grants in between cannot let it start a fresh turn in place again and again. The cap of two quanta keeps a requester that is cut short again and again from banking a long burst.

While a second-class requester h with a non-zero weight is a candidate in every cycle and no weight changes, the channel makes at most the sum over the other requesters r with a non-zero weight of (2 x W[r] - 1) deficit-round grants to others before it grants h. Owed grants come in addition, at most 8 for each deficit-round grant to another and 8 more, so with B that sum the channel makes at most B + 8 x (B + 1) second-class grants to others before it grants h, whatever the share account holds. First-class grants come in addition, bounded by the min rates. A first-class candidate in every cycle is granted after at most NUM_HOSTS + 1 first-class grants to others.

The in-flight count of channel c holds its second-class grants from the pick until the second cycle after their R or B handshake. A second-class log requester is counted like a host. A second-class grant is made only while the count after the previous cycle was below INFLIGHT_LIMIT, so the count never exceeds the limit, except after a COMMIT that lowers it. An INFLIGHT_LIMIT of 0 stops second-class traffic. The limit keeps second-class backlog out of the memory controller, where no priority applies, and software sets it near the unloaded bandwidth-delay product of the channel's memory. The reset value does not cap a channel below its tracker entries, because that product depends on the memory attached.

Share account
-------------

The QoS unit keeps the share account of the hosts for the whole pool, and each channel keeps one for its log requester. An account holds two signed levels per requester, a plain level A[r] and an open level B[r], which reset to 0. W[r] is the weight of the requester (WEIGHT, or LOG_WEIGHT). A requester is satisfied while A[r] > 0, and owed while it is satisfied or B[r] > 0.

The hosts' account takes the second-class host grants of every channel. Let n[h] be the number of grants of host h picked in cycle t on all channels together, G the sum of n[h] over the hosts, and G_open the same sum over the hosts that are not satisfied in cycle t+1. S is the sum of W over the hosts and S_open the same sum over the hosts that are not satisfied, both as of cycle t. The grants are entered at the end of cycle t+2, and the rises take the weights of cycle t+1:

* A[h] rises by W[h] x G and falls by S x n[h].
* If h is not satisfied in cycle t+1, B[h] rises by W[h] x G_open and falls by S_open x n[h].

Both levels are held within -M and M in every cycle, where M is 5 x NUM_CHANNELS x S, and B[h] is set to 0 at the end of every cycle that starts with the host satisfied. Grants of the log requester and the eviction requester do not enter. The flags of the levels after the entry are used by the picks of cycle t+3 on every channel.

The log requester's account of channel c takes the second-class grants of c, its own and those of the hosts. A grant of requester g picked in cycle t is entered at the end of cycle t+1. Here S is the sum of the hosts' weights and LOG_WEIGHT if the log requester had a request, and S_open the same sum over the requesters that were not satisfied (a host by the flag of the hosts' account), all as of cycle t:

* A[log] rises by LOG_WEIGHT, and falls by S if g is the log requester.
* If g is not satisfied, B[log] rises by LOG_WEIGHT, and falls by S_open if g is the log requester.

Both levels are held within -M and M, where M is four times the S formed in cycle t-1, and B[log] is set to 0 at the end of every cycle that starts with the log requester satisfied.

A level rises while its requester gets less than its weight's fraction of the second-class grants. The plain level measures that fraction against every requester, so a requester that is satisfied takes less than its weight would give it, because it is idle or held by its own ceiling, and it is served whenever it asks. The open level counts only the grants to requesters that are not satisfied, against their weights, so the bandwidth that satisfied requesters leave is shared among the others by weight (see Weighted share). The hosts' account covers the pool because a host's credits are paced by its fullest channel queue (see Credits). Its other queues then run empty at times, and the grants that it misses there are made up on the channels where it has heads, since it is owed on every channel. With random addresses the grants of a host still split evenly over the channels. The limit of the hosts' levels is five weight sums per channel because up to NUM_CHANNELS grants of a host enter in one cycle and the flags are used three cycles after the pick, and a lower limit would forgive a host the grants it takes meanwhile. The log requester serves one channel, so its account is that channel's, and its limit of four weight sums covers the owed grants that it takes before its own flag shows the first of them. A requester of weight 0 is owed only by a level built under an earlier weight, which its own grants bring down. The plain level of an idle requester rises to M, so it starts owed when it asks again. A weight change takes effect in the accounts within two cycles.

Trackers
--------

Each channel has TRACKERS entries. Every host has a reserve and a cap (TRACKER register, the same for every channel). With used[h] the entries of host h in use on the channel, shared = TRACKERS minus the sum of the host reserves, LOG_RESERVE and the EVICT_RESERVE in use (1 when written as 0), or zero if that is negative, and borrowed = the sum over hosts of max(0, used[h] minus reserve[h]):

* the host may take an entry only when used[h] < reserve[h], or when used[h] < cap[h] and borrowed < shared.

The reserve test is exact. The shared test sees allocations up to three cycles late and counts those as borrowed, so a host can be refused for a few cycles while borrowed < shared, but borrowed never exceeds shared. An entry is taken at the pick and freed when its response moves to a staging queue, for a fatal host as well. An entry of the log requester is freed in the second cycle after its R or B handshake, when its read data or its write completion passes to the trace logger, and its allocations never count as borrowed. The eviction requester takes an entry only while it has fewer than EVICT_RESERVE in use on the channel, its allocations never count as borrowed either, and its entry is freed when the eviction completes. The reset reserve is 1 and the reset cap is TRACKERS. No host holds a reservation at reset, since every MIN_RATE is 0, and one entry keeps every host able to progress. TRACKERS covers a loaded memory latency of 150 cycles at one line per cycle, and an entry that a reserve holds back unused is missing from the shared pool that the weighted shares need at that latency. Software that gives a host a minimum rate therefore sizes its reserve for it. Software keeps the sum of the host reserves, LOG_RESERVE and EVICT_RESERVE within TRACKERS. LOG_RESERVE is held back from the shared pool at all times, also while no capture or replay is in use, because the start drain of a capture does not free entries held by a host that withholds response credits. One host can therefore hold at most TRACKERS less the other hosts' reserves, LOG_RESERVE and EVICT_RESERVE, or the larger of its cap and its reserve if that is lower.

Weighted share
--------------

With every host saturating, a host's share of the pool bandwidth is its weight's fraction, except that no host receives more than its ceiling, and the bandwidth a host cannot take is shared by weight among the others. Formally, shares s[h] = min(ceiling[h], WEIGHT[h] x L), with L chosen so that the shares add up to the bandwidth the pool serves in the window. With random addresses every channel sees the same shares. The fairness target holds each host within 3% of s[h] over 50,000 cycles.

The ceiling of host h is what it can take alone: the lines per cycle it is served while it saturates the pool alone under the same traffic, with the same opcode mix, extents and memory latency, and at most the smaller of one line per cycle (its port rate) and 128 divided by its mean round trip in cycles (request at the port to response at the port) in that run. The ceiling is measured apart from the window being judged. A host that is served less than its share waits longer in the pool, so a round trip taken from the judged window would lower the ceiling of the host that is short.

Load class
----------

Every response carries the load class of its host, evaluated from state at most three cycles older than the response at the port. The class resets to between (1).

==============  ====  =======================================================================================================
Class           Code  Condition, first match wins
==============  ====  =======================================================================================================
back-pressured  3     a request credit is withheld because a share or slot count is full while the allowance is not reached
capped          2     the max bucket is below one line
below minimum   0     some MIN_RATE of the host is not zero and every min bucket with a non-zero rate holds at least one line
between         1     otherwise
==============  ====  =======================================================================================================

Fatal conditions
================

========================  ====  =====================================================================================================================================================================
Cause                     Code  Condition
========================  ====  =====================================================================================================================================================================
credit overflow           1     a request of a kind of which the host holds no credit
unknown opcode            2     opcode 7 or 10 to 15
busy tag                  3     a request whose tag is busy
outstanding               4     a request while 128 are outstanding
response credit overflow  5     see Credits
link down                 6     host_pool_link_up_i falls while the port is not fatal
response timeout          7     a response or snoop of the host has waited for RSP_TIMEOUT consecutive cycles while the port was active and the pool held no response credit (RSP_TIMEOUT 0 disables)
unexpected answer         8     an answer whose snoop ID names no snoop outstanding to the host
answer kind               9     an answer without data to a snoop that expects data, or with data to one that does not
snoop timeout             10    a snoop has not been answered in time, see Snoop timeout
========================  ====  =====================================================================================================================================================================

When a request meets several conditions, the cause recorded is the first in the order unknown opcode, credit overflow, busy tag, outstanding, and an answer is tested for cause 8 before cause 9. When a message cause and one of causes 5 to 7 or 10 arise together, either may be recorded. Link down counts from any falling edge of link up outside reset, during the map clear included.

The offending message is discarded and never answered. For causes 1 to 4, 8 and 9 the fatal cycle is the cycle in which the offending message is at the port. For causes 5 to 7 and 10 it is the cycle of the credit pulse, of the falling link-up or of the last waiting cycle, and a message at the port in that cycle may be processed or discarded. Every message at the port before the fatal cycle is processed, and every message after it is discarded.

After the fatal cycle:

* pool_host_active_o falls no later than the second cycle after the fatal cycle, and credit pulses and responses appear only while it is still high
* every response of the host that has not left the port when active falls, ERR from the error queue included, is dropped without spending a response credit, and its tag is released internally, so the outstanding count falls to zero
* no further snoop leaves for the host, and every snoop to it that has not been answered counts as answered (see Fatal hosts)
* the host STATUS shows fatal and the cause (and clearing), and STATUS.fatal_hosts the host's bit, no later than the second cycle after the fatal cycle
* IRQ HOST_FATAL is raised.

Requests processed before the fatal cycle go through decode and, if mapped, commit and complete at memory in order with every other request to their lines, so shared data stays consistent. Their commits on coherent extents follow Fatal hosts. Only the responses that left the port while active was still high are answered. Other hosts are unaffected. A later cause while the port is fatal changes nothing.

Restart
-------

A write of 1 to bit 0 of the host CTRL register restarts the port. It is taken only while the host is fatal, its outstanding count is zero, STATUS.clearing is clear (see Fatal hosts) and its link-up input is high, all in the cycle after the access phase of the write, and is ignored otherwise. A restart clears the fatal state and the cause, the tags, the request credit counts and the response credit count, and the port then activates as described under Port activation. Counters and the error log are kept. The restart is the only partial reset.

Reset
=====

While rst_n is low every control flop is reset. No credit pulse is sent, pool_host_active_o is low, no response is sent, AWVALID, WVALID, ARVALID, RREADY and BREADY are low, PREADY is low and pool_irq_o is low. No port accepts a transfer while the logic behind it is in reset. rst_n is asserted asynchronously and released through a two-flop synchronizer, so the block leaves reset on the second rising edge of clk after rst_n rises.

RAM contents are not reset. From the first cycle out of reset the extent table clears every map (2048 cycles, all hosts in parallel) and the reverse map, and each channel clears every set of its filter with its replacement pointer, all in the same 2048 cycles. The block then sets STATUS.init_done and IRQ INIT_DONE. No credit is returned and no extent command runs before that. PREADY, RREADY and BREADY stay low in the first cycle out of reset and are available from the second, so an APB access that is waiting when reset ends completes in the second cycle. A host can send its first request in the cycle of its first credit pulse. No other RAM is read before it is written.

A reset in mid-traffic abandons every request and every AXI transaction in flight. The memory slaves must be reset together with the block, as AXI4 requires. A write whose B had not been received may or may not have changed memory. Because active falls, hosts drop every line of a coherent extent that they hold, so the changes in modified lines are lost and memory keeps what it had. Every register returns to its reset value, the time base included.

Registers
=========

The registers are 32 bits wide at byte offsets. An access to an unmapped address completes with PSLVERR high and reads 0. An address whose bits [1:0] are not zero is unmapped. The host blocks of hosts at or above NUM_HOSTS, the channel and filter blocks of channels at or above NUM_CHANNELS and MIN_RATE[c] for c at or above NUM_CHANNELS are unmapped, and so are the registers of the filter in a build without it (see Builds without the filter). Bits not listed read 0 and ignore writes. A write to a read-only register and a read of a write-only register complete without error and have no effect, the read returning 0. PREADY is high in every access phase, so there are no wait states. Read data and PSLVERR are taken in the setup phase, so a read returns the state of the cycle before its access phase, and it sees every write whose access phase came before its own setup phase.

Writes honour PSTRB byte by byte. A byte whose strobe is clear keeps its value in every RW and shadowed field, IRQ_ENABLE, IRQ_STATUS (where it clears nothing) and the time registers. COMMIT, EXT_CMD, CTRL, TRACE_CTRL.arm and .stop and REPLAY_CTRL act only when PSTRB[0] is set, and any write to ERR_LOG clears it whatever the strobes.

The Access column of the register tables uses these terms.

================  ====================================================================================================================================================================================================
Access            Meaning
================  ====================================================================================================================================================================================================
RW                read and write
RW shadowed       read and write through a pending copy, applied by COMMIT (see below)
RO                read only
W1C               read, and a write of 1 clears the bit
WO                write-only pulse that reads 0 and acts once in the cycle after its access phase. A read whose setup phase is the cycle after the access phase may not yet see its effect, and every later read does.
RO, write clears  read only, and any write clears every field of the register
================  ====================================================================================================================================================================================================

Fields marked shadowed are written into a pending copy, which a read returns. A write of 1 to COMMIT bit 0 copies every pending field of every register to the active configuration, which changes as a whole one cycle after the COMMIT write. The rate buckets, the tracker shared pool, the response timeout and the snoop timeout take their values through registers of their own, so they apply a new value up to four cycles later than the active copy changes. Requests already captured are not affected. Pending and active copies both reset to the reset value.

Global registers
----------------

======  ==============  =======  ===============  ===========  ==========  ==================================================================
Offset  Register        Bits     Field            Access       Reset       Description
======  ==============  =======  ===============  ===========  ==========  ==================================================================
0x000   ID              [31:0]   id               RO           0x45444731  block identifier
0x004   BUILD           [3:0]    hosts            RO           build       NUM_HOSTS
\                       [7:4]    channels         RO           build       NUM_CHANNELS
\                       [16:8]   trackers         RO           build       TRACKERS
\                       [17]     coherent         RO           build       COHERENT
\                       [31:20]  records16        RO           build       LOG_RECORDS / 16
0x008   COMMIT          [0]      apply            WO           0           1 applies every pending shadowed field
0x00C   STATUS          [0]      init_done        RO           0           the map clear has finished
\                       [1]      ext_busy         RO           0           copy of EXT_STATUS.busy
\                       [15:8]   fatal_hosts      RO           0           bit 8+h is set while host h is fatal
0x010   IRQ_STATUS      [0]      extent_done      W1C          0           an extent command ended
\                       [1]      host_fatal       W1C          0           a host became fatal
\                       [2]      init_done        W1C          0           the map clear finished
\                       [3]      mem_error        W1C          0           SLVERR or DECERR on R or B of some channel, or a poisoned log read
\                       [4]      trace_stopped    W1C          0           TRACE_STATUS.stopped was set
\                       [5]      replay_diverged  W1C          0           replay diverged
\                       [6]      replay_done      W1C          0           every channel finished its replay
0x014   IRQ_ENABLE      [6:0]    enable           RW           0           bit i passes IRQ_STATUS bit i to pool_irq_o
0x018   INFLIGHT_LIMIT  [8:0]    limit            RW shadowed  TRACKERS    second-class grants in flight per channel
0x01C   RSP_TIMEOUT     [19:0]   cycles           RW shadowed  0x10000     response timeout, 0 disables
0x020   TRACE_BASE      [11:0]   extent           RW shadowed  0           first pool extent of the trace region, 0 means none
0x024   TIME_LO         [31:0]   time             RW           0           time bits [31:0], see Time base
0x028   TIME_HI         [15:0]   time             RW           0           time bits [47:32], see Time base
0x040   EXT_OWNERS      [7:0]    set              RW           0           owner set of the next command, bits at or above NUM_HOSTS read 0
0x044   EXT_ENTRY       [11:0]   index            RW           0           host extent index
\                       [27:16]  pool_extent      RW           0           pool extent (add)
\                       [28]     read             RW           0           read right (add)
\                       [29]     write            RW           0           write right (add)
\                       [30]     coherent         RW           0           coherent mapping (add)
0x048   EXT_CMD         [1:0]    op               WO           0           1 add, 2 release, 0 and 3 do nothing
0x04C   EXT_STATUS      [0]      busy             RO           0           a command is running
\                       [1]      done             RO           0           the last command ended, cleared by the next command
\                       [6:4]    code             RO           0           outcome of the last command, see Extents
0x050   SNOOP_TIMEOUT   [19:0]   cycles           RW shadowed  0x10000     snoop answer limit, 0 disables, see Snoop timeout
0x054   EVICT_RESERVE   [8:0]    reserve          RW shadowed  see below   tracker entries reserved for the eviction requester per channel
0x058   WALK_STATUS     [0]      busy             RO           0           a walk runs or waits on some channel
\                       [3:1]    reason           RO           0           reason of the oldest such walk, see Walk, 0 when idle
\                       [6:4]    host             RO           0           host of a fatal host's walk, 0 for other reasons
0x05C   SNOOP_TIMEOUTS  [31:0]   count            RO           0           hosts made fatal by a snoop timeout (cause 10), wraps at 2^32
======  ==============  =======  ===============  ===========  ==========  ==================================================================

The BUILD value is 0x2002C048 in the large build, 0x08024012 in the small build and 0x02020422 in the formal build. The INFLIGHT_LIMIT reset value is 192 in the large build, 64 in the small build and 4 in the formal build. The EVICT_RESERVE reset value is the number of victim slots per channel, 2 x NUM_HOSTS, where TRACKERS allows it. It is the larger of 1 and the smaller of 2 x NUM_HOSTS and TRACKERS / 8, rounded down, which is 16 in the large build, 4 in the small build and 1 in the formal build (see Evictions). An EVICT_RESERVE written as 0 is used as 1 and reads back as written, because evictions must always progress. SNOOP_TIMEOUTS adds one for each host made fatal with cause 10, two for two hosts in one cycle, in the cycle in which IRQ_STATUS.host_fatal is set, and clears only in reset. An IRQ_STATUS bit is set by its event and cleared only by writing 1 to it. pool_irq_o is registered, and is high in the cycle after some bit is set in both IRQ_STATUS and IRQ_ENABLE.

Time base
---------

The time base is a 48-bit counter that starts at 0 after reset and counts up by one every cycle, wrapping from 2^48 - 1 to 0. A read of TIME_LO returns time bits [31:0] and latches bits [47:32], both from its setup phase, and the next read of TIME_HI returns the latched bits. A write to TIME_HI sets a pending upper half (reset 0), which is never read back. A write to TIME_LO loads the time base with the pending upper half and the written data (a byte with a clear strobe takes the time base of the access phase), so the time base reads that value in the cycle after the access phase and counts up from there. The arrival timestamp of a request is the time base in cycle I1.

Host registers
--------------

The block of host h starts at 0x100 + 0x40 x h.

==========  ===========  =======  ===========  ================  ==========================  =======================================================
Offset      Register     Bits     Field        Access            Reset                       Description
==========  ===========  =======  ===========  ================  ==========================  =======================================================
+0x00       CTRL         [0]      restart      WO                0                           1 restarts the fatal port, see Restart
+0x04       WEIGHT       [7:0]    weight       RW shadowed       1                           DWRR quantum in lines
+0x08       MAX_RATE     [19:0]   rate         RW shadowed       0x10000                     max bucket rate, 4.16 lines per cycle
+0x0C       MAX_DEPTH    [15:0]   depth        RW shadowed       64                          max bucket depth in lines
+0x10       MIN_DEPTH    [15:0]   depth        RW shadowed       16                          min bucket depth in lines, every channel
+0x14       TRACKER      [8:0]    reserve      RW shadowed       see Trackers                tracker entries reserved per channel
\                        [24:16]  cap          RW shadowed       TRACKERS                    the host borrows no shared entry while it holds this many (its reserve stays available)
+0x18       CREDITS      [4:0]    read         RW shadowed       16                          read allowance, 1 to 16
\                        [12:8]   write        RW shadowed       16                          write allowance, 1 to 16
+0x1C       STATUS       [0]      fatal        RO                0                           the port is fatal
\                        [1]      active       RO                0                           pool_host_active_o
\                        [2]      clearing     RO                0                           the filters or the snoop queues still name the fatal host, see Fatal hosts
\                        [7:4]    cause        RO                0                           fatal cause, 0 when not fatal
\                        [16:8]   outstanding  RO                0                           busy tags
+0x20 + 4c  MIN_RATE[c]  [19:0]   rate         RW shadowed       0                           min bucket rate on channel c, 4.16 lines per cycle
+0x30       ERR_LOG      [0]      valid        RO, write clears  0                           an ERR response has been sent since the log was cleared
\                        [3:1]    code         RO, write clears  0                           error code of the first such ERR
\                        [15:8]   tag          RO, write clears  0                           its tag
+0x34       REQ_COUNT    [31:0]   count        RO                0                           requests accepted (not discarded), wraps
+0x38       RSP_COUNT    [31:0]   count        RO                0                           responses sent at the port, wraps
+0x3C       ERR_COUNT    [31:0]   count        RO                0                           ERR responses sent at the port, wraps
==========  ===========  =======  ===========  ================  ==========================  =======================================================

The TRACKER reset value is 0x00C00001 in the large build, 0x00400001 in the small build and 0x00040001 in the formal build. A CREDITS allowance written as 0 is used as 1 and one above 16 as 16, and reads back as written. Any write to ERR_LOG clears it, whatever the data. REQ_COUNT counts requests that decode rejects, and RSP_COUNT and ERR_COUNT count their ERR responses. Answers are not counted in REQ_COUNT and snoops not in RSP_COUNT. Responses dropped for a fatal host are not counted and not logged.

Channel registers
-----------------

The block of channel c starts at 0x400 + 0x40 x c. The counters below wrap at 2^32. The trace registers of the block, from +0x14 to +0x28, are listed under Trace capture and replay.

======  ==========  ======  =====  ======  =====  ============================================
Offset  Register    Bits    Field  Access  Reset  Description
======  ==========  ======  =====  ======  =====  ============================================
+0x00   GRANTS      [31:0]  count  RO      0      host requests granted, log commands excluded
+0x04   READS       [31:0]  count  RO      0      R beats
+0x08   WRITES      [31:0]  count  RO      0      W beats
+0x0C   MEM_ERRORS  [31:0]  count  RO      0      R or B handshakes with SLVERR or DECERR
+0x10   POISON      [31:0]  count  RO      0      R beats with RUSER 1
======  ==========  ======  =====  ======  =====  ============================================

GRANTS does not count eviction commits. READS, WRITES, MEM_ERRORS and POISON count log commands, write-backs, poison writes and evictions too. These counters clear only in reset, and reading one has no side effect.

Filter registers
----------------

The filter block of channel c starts at 0x600 + 0x40 x c. Its counters wrap at 2^32, clear only in reset and count the evictions of start walks too.

======  ===============  ======  =====  ======  =====  ======================================================================================================
Offset  Register         Bits    Field  Access  Reset  Description
======  ===============  ======  =====  ======  =====  ======================================================================================================
+0x00   FILTER_LOOKUPS   [31:0]  count  RO      0      commits that looked the filter up, eviction commits included
+0x04   FILTER_HITS      [31:0]  count  RO      0      commits of coherent requests whose line had a holder or was in the victim buffer
+0x08   FILTER_VICTIMS   [31:0]  count  RO      0      lines moved to the victim buffer, by misses and by walks
+0x0C   EVICTIONS        [31:0]  count  RO      0      eviction commits, poison evictions included
+0x10   SNOOPS           [31:0]  count  RO      0      snoops sent at the port
+0x14   OWNER_TRANSFERS  [31:0]  count  RO      0      answers with data taken into an owner slot (not the answer to a WR's SNP_INV, whose data is discarded)
+0x18   POISONED_LINES   [31:0]  count  RO      0      poison writes made for a fatal owner
======  ===============  ======  =====  ======  =====  ======================================================================================================

Trace capture and replay
========================

Each channel can log its commits into a ring of records, which spills to a reserved region of the pool through the channel's own arbiter. A captured log can later be replayed: the channels then admit host requests only in the logged order, so a multi-host interleaving is reproduced exactly on every channel.

Records
-------

A record is 128 bits.

========  =================  ======================  ======================================  =====================  ====================
Bits      Field              Commit record (type 1)  Gap record (type 2)                     Start record (type 3)  Stop record (type 4)
========  =================  ======================  ======================================  =====================  ====================
[2:0]     type               1                       2                                       3                      4
[5:3]     reserved or cause  0, eviction kind        0                                       trigger cause          stop cause
[8:6]     host               host                    0                                       0                      0
[11:9]    opcode             opcode                  0                                       0                      0
[19:12]   tag                tag                     0                                       0                      0
[55:20]   line               pool line               lost records, bits [35:0] of the count  0                      0
[79:56]   sequence           commit sequence number  first lost sequence number              next sequence number   next sequence number
[127:80]  time               arrival timestamp       time of writing                         cut time               time of the stop
========  =================  ======================  ======================================  =====================  ====================

A record of type 0 is padding, with every other field 0. Four records make one 512-bit ring line, record i of a line in bits [128i+127:128i], oldest at i = 0. The trigger causes are 1 host, 2 address range, 3 time window and 4 immediate (no trigger enabled). The stop causes are 1 window end, 2 record limit, 3 command and 4 region full.

The opcode of a host's commit record is its request opcode, 0 to 6, and its [5:3] is 0. An eviction commit is logged with opcode 7, host 0, tag 0, the victim's pool line and the time base of its pick cycle, and its [5:3] is 0 for an eviction and 1 for a poison eviction (see Walk). Answers are never logged, so three opcode bits hold every logged opcode. A WB or EVC that makes no memory access is logged like any other commit.

The sequence number of a start or stop record is the channel's sequence counter when the record is written, that is the number that the channel's next host or eviction commit will take. Commits of requests that arrived before the cut, and the evictions of the start walk, can still take numbers after the start record (see Start), so the first commit record need not carry the start record's number.

Arming and triggers
-------------------

Software arms capture by writing 1 to TRACE_CTRL.arm. The arm is refused, and sets TRACE_STATUS.refused without any other effect, while TRACE_BASE or LOG_RESERVE is 0, while a capture is armed, running or flushing, or while replay is active. An arm that is taken clears TRACE_STATUS except damaged, and the TRACE_RECORDS, TRACE_DROPPED and TRACE_SPILLED counters of every channel and sets TRACE_STATUS.armed. The mode, trigger, window, record limit and TRACE_URGENT fields are taken at the arm and held until the capture has stopped, so writes to them during a capture take effect at the next arm. The arm cycle is the cycle after the access phase of the arm write, and a stop, a replay start or an abort likewise takes effect in the cycle after the access phase of its write. The fields taken at an arm are those written before it or by the same write. TRACE_BASE and LOG_RESERVE must not be changed by a COMMIT while a capture is armed, running or flushing, or while replay is active.

Capture then starts at the first enabled trigger:

=============  ==================================================================================================================================================
Trigger        Condition
=============  ==================================================================================================================================================
host (1)       a request of a host in TRACE_HOST_MASK passes the decode checks, and its arrival time is at or after the arm cycle
range (2)      a request whose pool line lies in [TRACE_RANGE_BASE, TRACE_RANGE_LIMIT] passes the decode checks, and its arrival time is at or after the arm cycle
window (3)     the time base is inside the window [TRACE_WINDOW_START, TRACE_WINDOW_END) in a cycle at or after the arm cycle
immediate (4)  no trigger is enabled, and capture starts in the arm cycle
=============  ==================================================================================================================================================

Host and range triggers are evaluated at decode, so a triggering request always passes the decode checks and is logged unless the capture stops before it commits. The window test is modular: time t is inside when (t - start) mod 2^48 < (end - start) mod 2^48, so a wrap of the time base inside a window is harmless, and a window whose start equals its end is empty.

The start of a capture is a cut in arrival time. The cut is the arrival time of the triggering request for host and range triggers (the earliest arrival when several requests trigger in one cycle), the first time base value inside the window for the window trigger, and the time base in the arm cycle for an immediate start. When several triggers fire in one cycle, the cause recorded is the one whose cut is earliest, host before range before window on a tie. The start record carries the cut time. Arrival times are compared with the cut modulo 2^48 as well: a request is post-cut when (arrival - cut) mod 2^48 < 2^47.

While capture is armed, a queue head is not eligible for a grant until its age (time base minus arrival time) is at least 8 cycles in the cycle of the pick. This costs at most three cycles of latency while armed and ensures that no request that arrived at or after the cut has committed before the start reaches the channels.

Start
-----

The start reaches every channel in the same cycle, five cycles after the cycle whose time base is the cut, and each channel writes its start record at once. TRACE_STATUS moves from armed to capturing. On each channel the start is followed by a drain:

#. No host request and no eviction is granted until every command committed before the start has completed at memory (its R or B handshake). The first host grant is picked at the earliest in the cycle after the last of those handshakes.
#. A request that arrived before the cut (pre-cut) can then be granted. A request that arrived at or after the cut (post-cut) is not eligible until no pre-cut request for the channel remains in any host's queue or ingress pipeline.
#. While a pre-cut request remains for the channel, a host is not granted in two consecutive cycles.
#. With the filter, once no pre-cut request remains for the channel and the last pre-cut commit has passed the filter, the channel walks its filter and every line becomes a victim (see Walk). Victims are evicted as they come, without being logged. A post-cut request is not eligible until that walk has finished, the victim buffer is empty and every eviction has completed.

The channel logs every host and eviction commit made after its drain, in commit order, until the stop. Each host's logged requests on a channel are therefore exactly its post-cut requests to that channel, from the first one on. When the drain ends, memory holds the result of every pre-cut request and, with the filter, the owners' latest data written back by the walk, which is not logged, and no host holds a line of a coherent extent on the channel. A capture can be replayed when the hosts reissue their streams from the cut on memory that holds, on each channel, what it held when that channel's drain ended (see Replay).

The capture rule holds from the start to the stop, and during replay:

* A queue head whose channel line is in flight on its channel (committed and not completed, including a commit of the same cycle or of the previous cycle) is not eligible for a grant.
* A host is not granted on a channel in two consecutive cycles, because the line of the entry behind its head is not known in time. This rule also holds while capture is armed, so a host alone on a channel is served at half rate at most while capture is armed, runs or replays.
* Every command committed under the rule issues on AXI strictly in commit order, and a command committed after the rule ends never issues ahead of one committed under it.

The first two rules apply to the eviction requester as to a host. The in-flight test may report a line as in flight when it is not, which only delays the head, and never when it is. For a pick in cycle t it compares the head with the grant committed in cycle t-1 and with the grant picked in cycle t-1, which commits in cycle t, and looks up a counting filter of 2048 buckets as it stood in cycle t-1. The bucket of a line is the XOR of bits [10:0], [21:11] and [32:22] of its channel line and of bits [35:33] zero-extended, so channel lines c and c XOR 0x4008 always share a bucket. The bucket is taken from the channel line because that is the line the arbiter holds, and on one channel the mapping between pool line and channel line is one to one, so the test is exact in the same way. Pool lines p and p XOR 0x4008 of one channel share a bucket in every build, because their channel lines differ in two bits eleven apart. The filter holds every commit made under the rule from the end of its commit cycle until the end of the second cycle after its last R or B, or, for a commit without memory access, until it completes, and an R and a B of one bucket in one cycle lower its count by two. A grant picked while the rule holds is committed under the rule, also when its registered grant falls after the stop. At about 120 commands in flight, about 6% of heads find their bucket taken by another line and wait for up to one memory round trip. A head that waits is granted once no command of its bucket is in flight, in its turn among the other candidates, so it is never starved. Every command committed after the rule ends, woken or new, issues after every command committed under it. Together with the drain these rules make the AXI command sequence of each channel from its first logged command on equal the commands of its logged commit records, in order, for as long as capture runs. A record on a non-coherent extent gives one command, and a record on a coherent extent or of an eviction gives the commands of Outcomes, applied in order to a filter that starts empty.

Ring and spill
--------------

Each channel packs its records into a ring of LOG_RECORDS / 4 lines. A line is written into the ring when its four records are complete, or padded with type 0 records at the stop. The ring spills whole lines, oldest first, to the channel's part of the trace region through the log requester, a ninth requester of the channel arbiter with its own weight (LOG_WEIGHT) and tracker reserve (LOG_RESERVE). The n-th line of a capture (n = 0, 1, ...) is written to channel line (TRACE_BASE << (24 - k)) + n of its channel, so every channel has the same region size, (4096 - TRACE_BASE) x 2^(24 - k) lines, and every capture starts again at the first line of the region. Spill writes are WR commands with every strobe set and WUSER 0. A spill write to a region line n that is a multiple of 2048 is not requested while a spill write of the same channel to a region line from n - 4096 to n - 2049 still waits for its B, so that each B names its region line exactly. A spill write or log read answered with an error is handled as described under Failed log beats. Spill writes and log reads are not part of the compared command sequence and are not counted in GRANTS, and a command to the trace region never waits on a host command.

The log requester takes a tracker entry only within its reserve: it has fewer than LOG_RESERVE entries in use on the channel. LOG_RESERVE counts in the sum of reserves that defines the shared pool (see Trackers). The log requester is first class while its ring holds at least TRACE_URGENT lines, whenever the lossless hold below is on, and during replay. While second class it counts toward INFLIGHT_LIMIT like a host.

In lossless mode (TRACE_CTRL.best_effort 0) the arbiter grants no host request and no eviction on a channel whose ring holds at least its size minus four lines while capture runs or flushes. This leaves room for the records still in the pipeline, so no record is lost. In best-effort mode a record that finds the ring and the line being packed both full is dropped and counted in TRACE_DROPPED. When room returns, a gap record with the number of records lost and the sequence number of the first lost commit is written before the next commit record. A start or stop record is never dropped. A stop record that waits for room keeps the time and sequence number of the cycle in which the stop reached the channel, and a gap record for records lost before the stop goes ahead of it. Only commit records that are written count toward TRACE_RECORD_LIMIT, and a line counts toward the region when it is complete.

A channel requests the stop with cause 4 when it has written all but four lines of its region, so the stop record and the flush still fit.

Stop and flush
--------------

Capture stops at the first of these:

* the time base leaves the window (window trigger enabled), cause 1
* a channel has logged TRACE_RECORD_LIMIT commit records (0 means no limit), cause 2
* a write of 1 to TRACE_CTRL.stop, cause 3
* a channel's region is full as above, cause 4

The stop reaches every channel in the same cycle, one cycle after a record limit, region or command cause and five cycles after the first time base value outside the window, and each channel writes its stop record after its last commit record. When several causes arise in one cycle, the lowest code is recorded. The window ends a capture only when the time base leaves it after having been inside it at or after the cut, so a capture started by a host or range trigger after the window has passed is not stopped by it. A channel that reaches the record limit logs no further commit record even before the stop reaches it, so it holds exactly TRACE_RECORD_LIMIT commit records. Each channel then pads its last line with type 0 records and spills its whole ring. TRACE_STATUS moves from capturing to flushing (capturing clear, stopped clear) and sets stopped, with the stop cause, once every spill write of every channel has received its B. IRQ TRACE_STOPPED is raised at the same time. A stop written while capture is armed and not started, including the cycle in which a trigger is seen, ends the arm: no record is written, stopped is set at once with cause 3, and IRQ TRACE_STOPPED is raised. A stop written at any other time has no effect, and so has a stop written together with an arm to an idle capture, which arms it. TRACE_STATUS.stop_cause is set together with stopped and reads 0 while the capture runs or flushes.

Replay
------

Replay is started by writing 1 to REPLAY_CTRL.start. The start is taken only on an idle pool: no host has an outstanding request, no extent command is busy, no capture is armed, running or flushing, no log command or eviction is in flight, no walk runs or waits, and TRACE_BASE and LOG_RESERVE are not 0. A start that is not taken, including a start while replay is active, sets REPLAY_STATUS.refused and changes nothing else. A start that is taken clears REPLAY_STATUS and the divergence record, and sets REPLAY_STATUS.active. The pool must have the configuration of the capture (extents with their coherent flags, TRACE_BASE and the per-host settings), and REPLAY_LENGTH of each channel must hold the number of commit records to replay there, eviction records included. Memory must hold, on each channel, what it held when that channel's start drain ended in the capture (see Start), and no host may hold a line of a coherent extent, so the replay's own start walk finds no owner and writes nothing.

With the filter, each channel first walks its filter, every line becomes a victim and the victims are evicted without being matched against the log (see Walk). The channel presents its first record only after that walk has finished, its victim buffer is empty and every eviction has completed.

Each channel reads its log back from the first line of its region through the log requester (RD commands, with the same reserve and weight as spill writes), into its ring, and steps through the records in order. Padding and start records are skipped. A stop record ends the channel's replay. For each commit record only the named host is eligible on the channel, and only while its queue head has the record's opcode and pool line. For an eviction record only the eviction requester is eligible, and only while the oldest victim not yet committed has the record's pool line and kind ([5:3]). An eviction record names no host, although its host field is 0. The tag is not compared, because hosts allocate tags by completion timing, which replay changes on purpose. After a grant no host and no eviction is eligible in the next cycle, because the channel then moves to the next record, so a channel in replay grants at half rate at most. The capture rule applies while a channel replays.

A channel is done when it has replayed REPLAY_LENGTH commit records or reached a stop record (at once when REPLAY_LENGTH is 0), and it then returns to live mode on its own. A done channel that kept its gate closed could hold a host's queue on that channel full, withhold that host's credits and so keep another channel from ever receiving its next logged request. When every channel is done, REPLAY_STATUS.active clears, done is set and IRQ REPLAY_DONE is raised.

A divergence is raised on a channel in replay when:

=====  ===================================================================================================================
Cause  Condition
=====  ===================================================================================================================
0      the named host's head, or for an eviction record the oldest victim not yet committed, is present and does not match
1      the record has not been granted for REPLAY_TIMEOUT cycles (0 disables the timeout)
2      the next record is a gap record, or of type 5 to 7
3      the record is a host's commit record, and the named host is fatal or its port is not active
4      the next line of the log is marked as failed (see Failed log beats)
=====  ===================================================================================================================

REPLAY_LENGTH is taken at the start, and REPLAY_TIMEOUT applies at once. The timeout counts the cycles in which a record is presented to the arbiter without a grant. When several of causes 0 to 3 hold on a channel in one cycle, the lowest is reported. Cause 4 is tested alone, because a marked line presents no record. A channel does not become done in the cycle in which it diverges. A record that names a host at or above NUM_HOSTS diverges with cause 3 and observed valid clear. A divergence is reported two cycles after its condition, and a record granted in between is consumed.

A replay always advances, finishes or diverges. While a channel replays, a named host whose head matches the presented record in a cycle without a host grant, and whose other eligibility terms hold in that cycle, is granted in the next cycle in which it may take a tracker entry, unless the log requester is granted in that cycle. No other host is granted while a record is presented. With REPLAY_TIMEOUT not 0, a record is presented without a grant for at most REPLAY_TIMEOUT + 1 cycles, and the channel then diverges. While the log offers a line, a replaying channel keeps its gate closed without a presented record for at most 3 consecutive cycles in which it neither takes a line nor loads a record.

The first divergence is kept in REPLAY_DIV0 to REPLAY_DIV3 (the lowest channel when several diverge in one cycle), REPLAY_STATUS.diverged is set, active clears and IRQ REPLAY_DIVERGED is raised. Every channel falls back to live mode in the same cycle. Requests still queued are then served in live mode, every request is answered exactly once, and commands committed under the capture rule still issue before any later command. A write of 1 to REPLAY_CTRL.abort ends replay the same way without a divergence record, and without setting done or diverged. A divergence or the completion of the last channel in the cycle of an abort is reported as such, and the abort then has no effect.

Note that REPLAY_TIMEOUT 0 can hang a replay: a named host that stops sending without going fatal then holds its channel, and through its credits the other channels, for ever. Cause 3 keeps a fatal or inactive host from doing so.

=========  ===============  ========================================================================================
Bits       Field            Meaning
=========  ===============  ========================================================================================
[2:0]      type             5
[5:3]      cause            as in the table above
[7:6]      channel          channel of the divergence
[10:8]     host             host named by the record, 0 for causes 2 and 4
[13:11]    expected opcode  opcode of the record, 0 for causes 2 and 4
[16:14]    observed opcode  opcode of the named host's head, 7 for a victim, 0 when observed valid is clear
[17]       observed valid   the named host had a queue head (or a victim), 0 for causes 2 and 4
[23:18]    reserved         0
[47:24]    sequence         sequence number of the record (the first lost number for a gap record), 0 for cause 4
[83:48]    expected line    pool line of the record, 0 for cause 2, the region line n of the marked line for cause 4
[119:84]   observed line    pool line of that head, 0 when observed valid is clear
[127:120]  reserved         0
=========  ===============  ========================================================================================

Failed log beats
----------------

A spill write whose B carries SLVERR or DECERR is a failed spill write. A log read whose R carries SLVERR or DECERR, or OKAY with RUSER 1, is a failed log read. EXOKAY is taken as OKAY. Both raise IRQ MEM_ERROR, including a poisoned log read and a failed log read that returns after the replay has ended, and count in MEM_ERRORS or POISON like any other handshake. A log read of the damaged line below raises IRQ MEM_ERROR only when its own response failed. A failed spill write still counts in TRACE_SPILLED.

Each channel keeps the lowest region line n whose spill write failed in the latest capture, in TRACE_DAMAGED_LO and TRACE_DAMAGED_HI with a valid bit, and TRACE_STATUS.damaged is set while any channel holds one. The later lines are still spilled. Both include every failed spill write of a capture from the cycle in which TRACE_STATUS.stopped is set. Both are cleared when a capture starts, not at the arm, because an arm that ends before its start writes nothing to the region and leaves the stored log as it was. Reset clears them as well, so the damage of a log is known only until the next reset.

A failed log read marks the ring line that it fills. A log read of the region line held in TRACE_DAMAGED on its channel marks its line whatever its response, so a line left in memory by an earlier capture is never replayed as part of this one. A marked line is never decoded: it never counts as padding, none of its records is skipped or presented to the arbiter, and it is reached only after every record of the lines before it. When a channel's replay reaches a marked line, the channel diverges with cause 4. Records before the marked line replay normally, and every channel returns to live mode as for any divergence. A channel that is done before it reaches a marked line raises no divergence for it, because log reads run ahead of the replayed records.

Trace and replay registers
--------------------------

Offsets written as ch +x lie in the block of every channel (see Channel registers), and the others in the global block.

========  =====================  ======  ==============  ===========  ===============  ===================================================
Offset    Register               Bits    Field           Access       Reset            Description
========  =====================  ======  ==============  ===========  ===============  ===================================================
0x080     TRACE_CTRL             [0]     arm             WO           0                1 arms capture
\                                [1]     stop            WO           0                1 stops capture
\                                [2]     best_effort     RW           0                0 lossless, 1 best effort
\                                [4]     host_trigger    RW           0                enable the host trigger
\                                [5]     range_trigger   RW           0                enable the address range trigger
\                                [6]     window_trigger  RW           0                enable the time window trigger
0x084     TRACE_STATUS           [0]     armed           RO           0                waiting for a trigger
\                                [1]     capturing       RO           0                capture running
\                                [2]     stopped         RO           0                capture stopped and flushed
\                                [3]     refused         RO           0                the last arm was refused
\                                [6:4]   stop_cause      RO           0                as in the stop record
\                                [8]     lost            RO           0                records were dropped
\                                [9]     damaged         RO           0                a spill write of the latest capture failed
0x088     TRACE_HOST_MASK        [7:0]   hosts           RW           0                hosts that trigger, bits at or above NUM_HOSTS read 0
0x090     TRACE_RANGE_BASE_LO    [31:0]  line            RW           0                pool line bits [31:0]
0x094     TRACE_RANGE_BASE_HI    [3:0]   line            RW           0                pool line bits [35:32]
0x098     TRACE_RANGE_LIMIT_LO   [31:0]  line            RW           0                pool line bits [31:0], inclusive
0x09C     TRACE_RANGE_LIMIT_HI   [3:0]   line            RW           0                pool line bits [35:32]
0x0A0     TRACE_WINDOW_START_LO  [31:0]  time            RW           0                time bits [31:0]
0x0A4     TRACE_WINDOW_START_HI  [15:0]  time            RW           0                time bits [47:32]
0x0A8     TRACE_WINDOW_END_LO    [31:0]  time            RW           0                time bits [31:0], exclusive
0x0AC     TRACE_WINDOW_END_HI    [15:0]  time            RW           0                time bits [47:32]
0x0B0     TRACE_RECORD_LIMIT     [31:0]  records         RW           0                commit records per channel, 0 means none
0x0B4     TRACE_URGENT           [11:0]  lines           RW           LOG_RECORDS / 8  ring level that makes the log requester first class
0x0B8     LOG_WEIGHT             [7:0]   weight          RW shadowed  1                DWRR quantum of the log requester
0x0BC     LOG_RESERVE            [8:0]   reserve         RW shadowed  see below        tracker entries reserved for the log requester
0x0C0     REPLAY_CTRL            [0]     start           WO           0                1 starts replay
\                                [1]     abort           WO           0                1 returns every channel to live mode
0x0C4     REPLAY_STATUS          [0]     active          RO           0                replay running
\                                [1]     diverged        RO           0                a divergence was raised
\                                [2]     done            RO           0                every record replayed
\                                [3]     refused         RO           0                the last start was refused
0x0C8     REPLAY_TIMEOUT         [19:0]  cycles          RW           0x10000          wait limit per record, 0 disables
0x0D0     REPLAY_DIV0            [31:0]  record          RO           0                divergence record bits [31:0]
0x0D4     REPLAY_DIV1            [31:0]  record          RO           0                bits [63:32]
0x0D8     REPLAY_DIV2            [31:0]  record          RO           0                bits [95:64]
0x0DC     REPLAY_DIV3            [31:0]  record          RO           0                bits [127:96]
ch +0x14  TRACE_RECORDS          [31:0]  records         RO           0                commit records logged by the channel
ch +0x18  TRACE_DROPPED          [31:0]  records         RO           0                records dropped in best-effort mode
ch +0x1C  REPLAY_LENGTH          [31:0]  records         RW           0                commit records to replay on the channel
ch +0x20  TRACE_SPILLED          [31:0]  lines           RO           0                ring lines spilled by the channel
ch +0x24  TRACE_DAMAGED_LO       [31:0]  line            RO           0                lowest region line with a failed spill write, bits [31:0]
ch +0x28  TRACE_DAMAGED_HI       [3:0]   line            RO           0                bits [35:32]
\                                [31]    valid           RO           0                a spill write of the latest capture failed on the channel
========  =====================  ======  ==============  ===========  ===============  ===================================================

The LOG_RESERVE reset value is the larger of 1 and TRACKERS x 11 / 64, rounded down: 33 in the large build, 11 in the small build and 1 in the formal build. It is enough for a fifth of a channel's bandwidth-delay product, so the spill keeps up with a saturated channel. The three channel counters are cleared by an arm that is taken, and count up to 2^32 - 1, where they stay. TRACE_STATUS.lost is set when some channel drops a record while capture runs or flushes.

Coherent sharing
================

Hosts may cache lines of coherent extents. Each channel keeps a snoop filter, which lists for every such line that a host may hold the holders of the line and whether one of them owns it. A shared line has one or more holders with clean copies. An owned line has exactly one holder, which may have modified it without telling the pool. The filter is inclusive, and a line that it does not list is held by nobody. Before an access that conflicts with a host's copy goes to memory, the pool sends that host a snoop on the response lane and waits for its answer on the request lane. An owner's answer carries the line, which the pool writes back before the access. Non-coherent extents behave exactly as in a block without the filter.

RD, WR and WRM are valid on coherent extents and leave no copy at the requester. RDS reads a line for a shared copy, RDO reads it for ownership, WB gives an owned line back with its data and EVC reports a dropped copy.

Coherent extents
----------------

An add with EXT_ENTRY.coherent set makes a coherent mapping. Every owner's entry gets the coherent bit, and the reverse map entry of the pool extent is set to {present, host extent index}. The reverse map has one entry per pool extent and gives the host line address of a filter line for its snoops, {host extent index, pool line bits [23:0]}. Every owner of a coherent mapping therefore maps the pool extent at the same index. An add is refused with COHERENT_BUSY when the reverse map entry of its pool extent is present, whether the add is coherent or not. A coherent pool extent is therefore mapped only once. A non-coherent mapping that exists before a coherent add of the same pool extent is not detected. Software must release it first, because accesses through it bypass the filter.

A release of a coherent mapping must name all its owners and no other host. It is refused with COHERENT_BUSY when the owners' entries at the index are neither all non-coherent nor all coherent with one pool extent, or when a host outside the owner set holds a coherent entry of that pool extent at the index. A release of non-coherent entries runs as described under Extents. A coherent release runs in these steps:

#. The map write clears the valid bit of every owner's entry and keeps its coherent bit, which puts the entry into the releasing state, and flips the owners' epochs. The first drain follows as for any release.
#. When the first drain has completed, every channel walks its filter, and every line of the pool extent becomes a victim (see Walk).
#. When no line of the pool extent is left in any filter or victim buffer and every eviction of such a line has completed, a second map write clears the owners' entries and flips the owners' epochs again.
#. The release ends when the second drain has completed, and the reverse map entry is cleared then.

In the releasing state WB and EVC pass decode, with the rights of the entry, and every other opcode gets ERR 1. An owner that wrote a line before the release can therefore still give it back. A WB that a host sends before it answers the walk's snoop of the line is at the port before the second map write, so a host that keeps the answer rules never loses a writeback to a release.

The first map write of a coherent release is made two cycles later than that of other releases, because the reverse map entry is read and checked first, so no earlier than the seventh cycle after the access phase of the EXT_CMD write. The walk is requested in the cycle after the first drain has completed. The filters report the walk complete when the condition of step 3 holds, and the second map write is made as soon as the owners' lookup skids are then empty. The release ends three cycles after the last completion of the second drain, or three cycles after the walk's completion when no request of the owners is in flight.

The walk of a coherent release does not start on a channel while replay is active, because its victims could never be committed under the replay gate. It starts when the replay has ended, and the release waits for it. Note that a release during replay also puts the owners' entries into the releasing state, so requests that the log names may get ERR 1 and the replay then diverges or times out.

Filter
------

A channel's filter has FILTER_SETS sets of FILTER_WAYS ways. The set of a line is channel line bits [log2(FILTER_SETS)-1:0]. A way holds a tag (the other bits of the channel line), a holder vector with one bit per host and an owned bit. A way whose holder vector is zero is free. Lines taken out of a set wait for their eviction in the victim buffer of the channel, which has two slots per host.

The state of a line is one of these:

* absent: the line is in no way and not in the victim buffer, or it is in the victim buffer with no holder
* shared: one or more holders, not owned
* owned: exactly one holder, the owner.

Every commit on a coherent extent and every eviction commit looks the filter up once. The lookup takes three stages beside the hazard unit, F1 in the commit cycle (H1), F2 and F3, and the entry receives its snoop plan at the end of F3. The filter behaves as if the commits were applied one at a time in commit order, so a lookup sees every change of the commits before it, including a victim made by the commit of the previous cycle.

A commit that adds a holder to a line that is in no way and not in the victim buffer inserts the line into its set, in the free way of lowest index. When the set has no free way, the line takes the way at the set's replacement pointer, and the old line moves with its holders and owned bit to the victim buffer. Whenever a line is placed in the way that the pointer names, free or not, the pointer advances by one modulo FILTER_WAYS. A hit does not move the pointer. The pointer is reset to 0 by reset. The pointer of a set that holds no line reads as 0, whatever value was left in it, and the placement then advances it from 0 as usual. Every victim therefore follows from the commit sequence alone, whichever walks have run. A commit that leaves a line in a set with no holder frees its way. A commit to a line in the victim buffer updates the line there, and the line stays in the buffer until its eviction. Only RDS and RDO of a host that is not fatal add holders, and only they can insert a line or make a victim.

Outcomes
--------

The table gives the outcome of a commit by host A, which is not fatal, for each state of its line before the commit. B is another host, and the others are the holders other than A. A write-back writes the owner's line from its answer, with every strobe set and WUSER the answer's poison bit. A poison write writes the line with every strobe set, WDATA 0 and WUSER 1. A write-back whose B carries SLVERR or DECERR, an eviction's included, is followed by a poison write of the line, so later readers see poison. A poison write is never followed by another. The commit's own access follows the B of its write-back, or of that poison write. Read, write and masked write are the commit's own access, as on a non-coherent extent. A fatal host changes these outcomes as given under Fatal hosts.

========  ==================  =======================  =========================  ======================  ========
Commit    State before        Snoops                   Memory                     State after             Response
========  ==================  =======================  =========================  ======================  ========
RD        absent or shared    none                     read                       unchanged               DATA
RD        owned by B          SNP_DATA to B            write-back, read           shared by B             DATA
RD        owned by A          none                     read                       unchanged               DATA
WR        absent              none                     write                      absent                  CMP
WR        shared              SNP_INV to the others    write                      absent                  CMP
WR        owned by B          SNP_INV to B             write, B's line discarded  absent                  CMP
WR        owned by A          none                     write                      absent                  CMP
WRM       absent              none                     masked write               absent                  CMP
WRM       shared              SNP_INV to the others    masked write               absent                  CMP
WRM       owned by B          SNP_INV to B             write-back, masked write   absent                  CMP
WRM       owned by A          none                     masked write               absent                  CMP
RDS       absent              none                     read                       shared by A             DATA
RDS       shared              none                     read                       A added to the holders  DATA
RDS       owned by B          SNP_DATA to B            write-back, read           shared by A and B       DATA
RDS       owned by A          none                     read                       unchanged               DATA
RDO       absent              none                     read                       owned by A              DATA
RDO       shared              SNP_INV to the others    read                       owned by A              DATA
RDO       owned by B          SNP_INV to B             write-back, read           owned by A              DATA
RDO       owned by A          none                     read                       unchanged               DATA
WB        owned by A          none                     write                      absent                  CMP
WB        shared, A a holder  none                     none                       A removed               CMP
WB        any other           none                     none                       unchanged               CMP
EVC       A a holder          none                     none                       A removed               CMP
EVC       any other           none                     none                       unchanged               CMP
eviction  absent              none                     none                       leaves the buffer       none
eviction  shared              SNP_INV to every holder  none                       leaves the buffer       none
eviction  owned by B          SNP_INV to B             write-back                 leaves the buffer       none
========  ==================  =======================  =========================  ======================  ========

Note the following for the table:

* A commit never snoops its own host. The requester of a WR, WRM, WB or EVC must not keep a copy of the line, and an owner that sends RD, RDS or RDO receives memory's data, which lacks its unwritten changes.
* A WB of a line that A does not own and every EVC complete without memory access. The CMP of such a commit joins its host's ready list as soon as it has no predecessor on its line or its predecessor has woken it.
* The state after is the one in the table whatever the memory answers. An R or B with SLVERR or DECERR on any command of the commit turns its response into ERR 4 or 5, with the code of the first such command, so a requester never takes data whose write-back failed. An RDS or RDO answered with ERR 4 or 5 still makes A a holder or the owner, and an owner made so holds no valid line (see Snoops and answers).
* An eviction takes the holders of its line at its lookup, and the line leaves the victim buffer at F3, while its slot is freed as given under Evictions. Its kind (eviction or poison eviction) changes nothing in the table.

Snoops and answers
------------------

A commit that needs snoops makes them ready, one snoop per host, when it has no predecessor on its line or its predecessor has woken it, and issues its own access only after every answer has arrived and after the B of every earlier command of the commit. A commit on a coherent extent wakes its successor on the line as on any other line, in the second cycle after its last R or B handshake, or, when it makes no memory access, in the cycle after its response has joined its host's ready list on the channel, which it joins as soon as it has no predecessor or has been woken. An eviction without a write-back has no response and wakes its successor once every answer has arrived, so that no host is given the line while another may still use its copy.

Each (channel, host) pair keeps its responses and snoops in the order in which they became ready, a snoop behind the response whose wake let it become ready, and its staging FIFO takes them in that order. A host therefore receives its response and then the snoop of a later commit to the same line in commit order, while a line never waits for another host's staging. The responses and snoops that a host receives for one line leave the port in the commit order of their entries, and a host has at most one snoop outstanding per line.

A snoop carries its opcode, the host line address of the line on ``pool_host_rsp_line_o`` and the snoop ID on ``pool_host_rsp_snoop_id_o``. The snoop ID is {channel in [9:8], tracker entry in [7:0]}. Snoops spend a response credit each. SNP_DATA is sent only to an owner, for an RD or RDS of another host, and every other snoop of the table is SNP_INV.

A snoop that expects data is made ready only when its commit holds one of the owner's two owner slots on the channel, which receive the answer's data in the owner's write-data bank. The SNP_INV of a WR to the owner is the exception: it takes no owner slot, because its data is discarded on arrival. Owner slots are given in commit order. A commit whose owner has no free slot waits for one, and every later commit on the channel with a snoop that expects data from the same host waits behind it, so a slot is never held by a commit that strict issue keeps behind an older one that waits for a slot. A snoop without data waits only for its commit's predecessor. At most two snoops that expect data are outstanding or staged per host and channel. An owner slot is freed when the W beat of its entry reads it. When its data never arrives (fatal host), it is freed when the entry issues its own command, or, for an eviction, when the eviction completes.

A snoop is outstanding from the cycle after it is at the port up to the cycle in which its answer is at the port, and the answer names it by its snoop ID. SNP_DATA, and SNP_INV to an owner, expect SNP_DATA_ACK. SNP_INV to a holder that does not own expects SNP_ACK. An answer that names no snoop outstanding to its host, including a second answer to one snoop and a snoop ID with a channel or entry that the build does not have, makes the host fatal with cause 8. An answer of the other kind makes it fatal with cause 9. Answers need no credit, because every snoop has room for its answer. The pool judges the kind of an answer from its filter, so whether an answer carries data follows from the commit sequence, which replay needs.

A host must answer every snoop, without waiting for a response to any request of its own, because its later requests to the line wait behind the snooping commit. It answers with data exactly when it owns the line in the pool's view at the snoop's commit. Because of the order above, it can tell this from the messages that it has received for the line, in their order, starting from none:

=============================================  ==========================================================================
Message received for the line                  Host's state afterwards
=============================================  ==========================================================================
DATA of its RDO                                owner
ERR 4 or 5 of its RDO                          owner without a valid line
DATA of its RDS                                owner if it was the owner, otherwise holder
ERR 4 or 5 of its RDS                          owner without a valid line if it was the owner, otherwise holder
CMP, or ERR 4 or 5, of its WR, WRM, WB or EVC  none
SNP_INV, once answered                         none
SNP_DATA, once answered                        holder
any other response                             unchanged
=============================================  ==========================================================================

Decode errors (ERR 1, 2, 3 and 6) do not change the state. An owner answers with the line as it holds it, from its cache or from a WB or EVC that it has sent and not yet seen completed, so it must keep the data of a line that it gives up until the CMP of that WB or EVC. The line of a WB in flight answers at most one snoop with data: once the host has answered SNP_DATA from it, the host is a holder, and a later snoop of the line that reaches it before the WB's CMP is answered without data. An owner without a valid line answers with poison set, and gives the line back by WB with poison set, until it has itself written all 64 bytes of the line. An owner may modify its line without telling the pool and must not drop it silently. An owner that has modified the line must give it back with WB. EVC is meant for an unmodified line, and an owner that gives up a modified line with EVC loses its changes, unless a snoop committed before the EVC takes the line. A holder that does not own answers SNP_ACK whether or not it still has the copy, and may drop a shared copy silently. After SNP_INV a host must not use its copy, and after SNP_DATA it must not modify it.

Evictions
---------

The victim buffer keeps its victims in the order they were made. A victim made by a miss takes a slot of the requester. A grant of an RDS or RDO head on a coherent extent reserves one of its host's slots on the channel, which the commit keeps for its victim or releases at F3 when it makes none. A victim keeps its slot until its eviction has completed. The slot is judged at the pick, as the tracker entry is. An RDS or RDO head on a coherent extent is eligible only while its host has a slot that no earlier pick has reserved, counting the reservations of every earlier pick. A host that misses into full sets therefore waits only for its own evictions, and its later heads wait behind it in its queue. Other opcodes make no victim and are not held.

The eviction requester of a channel, requester NUM_HOSTS + 1 of its arbiter, commits the oldest victim not yet committed. It is first class whenever it is a candidate, takes a tracker entry only within EVICT_RESERVE, has no rate bucket and does not count toward INFLIGHT_LIMIT. Like a host it needs a short issue backlog, and it is subject to the capture rule and the lossless hold. An eviction commit passes the hazard unit on the victim line and then the filter. It takes the channel's next sequence number, is logged (see Records) and is counted in EVICTIONS, not in GRANTS. It sends SNP_INV to every holder, writes an owner's line back and sends no response. It completes when every answer has arrived and, after a write-back, in the second cycle after the B of its last write, and its entry is then freed. Because every victim holds a slot until its eviction has completed, at most 2 x NUM_HOSTS evictions are in flight on a channel. With EVICT_RESERVE below 2 x NUM_HOSTS an eviction may wait for a tracker entry, and every later victim of the channel waits behind it.

While every way of a set is taken, each RDS or RDO that misses into the set makes a victim, and such misses commit no faster than the evictions. T is the life of an eviction entry:

* T = H + 13 cycles for a victim that is not owned
* T = H + Lw + 18 cycles for an owned victim.

H is the holders' answer time (snoop at the port to answer at the port) and Lw the memory's write latency (AW handshake to B handshake). On a channel, misses into full sets commit at most at EVICT_RESERVE / T per cycle, and those whose victims are owned by one host at most at 2 / (H + 11) per cycle, because an owner slot is held from the eviction's F3 until its W beat reads the bank. Each victim holds its slot from the pick of its miss to the completion of its eviction, at least T + 5 cycles (the miss's three filter stages, the eviction's pick in the cycle after its F3, the eviction's life and the next pick of the slot), so the misses of one host commit at most at 2 / (T + 5) per cycle. Each miss and its eviction take a grant each, so misses commit at most every other cycle. The rate is therefore at most min(EVICT_RESERVE / T, 2 x M / (T + 5), 2 x N / (H + 11), 1/2) when M hosts miss and the victims are owned by N hosts. With EVICT_RESERVE 16, H = 20 and Lw = 100, T is 33 cycles for a victim that is not owned and 138 cycles for an owned one. A channel then takes about 0.42 misses into full sets per cycle when no victim is owned and eight hosts miss (0.48 with ten or more), about 0.12 when every victim is owned and the owners are two or more hosts, and about 0.065 when one host owns every victim. One host alone takes at most about 0.053 per cycle, or 0.014 when its victims are owned. A victim without holders takes no snoop and no memory access. Commits that hit, or that find a free way, are not limited by this and commit at up to one per cycle per channel.

Walk
----

A walk visits the sets of a channel's filter in increasing set order. Each step takes at most one victim, the qualifying line in the lowest-numbered way, and the next step reads the same set again when the step found a further qualifying line, or the next set otherwise. A step reserves a free victim slot when it enters F1, the lowest free slot of any host for a release, capture or replay start walk and of the fatal host itself for a fatal walk, and the walk pauses while no such slot is free. A victim of a release walk can therefore take a slot of a host whose RDS and RDO heads are then held until the victim has been evicted.

=============  ====  ===========================================================  ==============================================================================================================
Reason         Code  Starts on a channel                                          Effect
=============  ====  ===========================================================  ==============================================================================================================
release        1     when the first drain of a coherent release has completed     every line of the pool extent becomes a victim
fatal host     2     see Fatal hosts                                              the host leaves the holders of every shared line, and every line that it owns in a set becomes a poison victim
capture start  3     when no pre-cut request remains for the channel (see Start)  every line becomes a victim
replay start   4     when the start is taken (see Replay)                         every line becomes a victim
=============  ====  ===========================================================  ==============================================================================================================

Each step of a fatal host's walk removes the host from the holders of every other line of its set and of every line in the victim buffer, and a line left without holders in the set frees its way. The lines that the host owns in the set are the walk's victims, and each of them, like a line in the victim buffer that the host owns, becomes a lost line without holders. Every victim that a fatal host owned, whether it was made before the walk or by it, is evicted with a poison write in place of the write-back. Once the walk's first step has passed, such a victim is a poison eviction (kind 1 in its record). An eviction committed before that step is logged with kind 0 and still writes poison, because its owner is fatal (see Fatal hosts). Such a victim is a lost line until its poison is written. The first commit that reads it from the victim buffer (RD, RDS, RDO or WRM) makes the poison write before its own access, a WR makes none because it writes every byte, and the eviction then writes nothing, so a read between the walk and the eviction never returns memory without poison.

A walk step takes the lookup of the filter in a cycle in which no commit enters F1. While a walk runs on a channel, no head on a coherent extent and no eviction is granted there in two consecutive cycles, so the walk takes at least every other cycle. Each channel counts the lines in its filter and victim buffer, and a walk on a channel whose count is zero ends without a step, with its done reported in the third cycle after it reaches the head of the channel's walks. Any other walk finishes within 2 x (FILTER_SETS + V) + FILTER_WAYS + 3 cycles plus its pauses for victim slots, which free as evictions complete, where V is the number of its victims. The further steps in the last set come every third cycle, because the walk then waits for the set's update before it knows whether the walk has ended. A capture or replay start therefore costs no walk time on a channel whose filter and victim buffer are empty. A step is applied between two commits like a commit of its own. The walks of a channel run one at a time, in the order in which they become ready. WALK_STATUS shows busy while a walk runs or is waiting on some channel, with the reason and host of the oldest such walk. A walk does not refuse an arm, but a replay start is refused while a walk runs or waits.

Fatal hosts
-----------

A host that is fatal is never snooped and never made a holder:

* A snoop to a fatal host is not sent. Every snoop to it that is waiting or outstanding in its fatal cycle, or is planned later, counts as answered, a holder's answer without data and an owner's answer as a lost line. Where a lost line would be written back, a poison write (see Outcomes) is made instead. A WR discards the lost line as usual.
* A commit removes every fatal host that it would snoop from the holders of its line.
* A commit of a fatal host acts as follows: RDS and RDO act as RD, EVC changes nothing, and a WB of a line that the host owns writes it as usual. A WB that commits after a commit that counted the host's answer as a lost line finds the line no longer owned by the host, so it writes nothing, and a line poisoned by that commit stays poisoned.
* The fatal host's walk starts on every channel only after every request of the host at the port before its fatal cycle has committed or been rejected by decode, so its writebacks land before its owned lines are poisoned.

Whether a commit of a request made just before the fatal cycle sees its host as fatal is not visible at the ports. An RDS or RDO of the host whose DATA left the port made the host a holder or the owner, and a line that it then owned is poisoned. For an RDS or RDO whose response was dropped, a verifier must accept either outcome, a poison write of a line that the request left owned or none.

STATUS.clearing of the host is set from its fatal cycle until its walk has finished on every channel and every snoop to it that was waiting in the pool has been dropped. A restart may follow at once, because the walk has removed the host from every line of the filters and victim buffers and no snoop to it remains. A restart written while it is set is ignored (see Restart), which keeps a restarted host from being snooped for a line that it held before.

Snoop timeout
-------------

Let s be the cycle in which a snoop is at the port. A snoop answered at the port no later than cycle s + SNOOP_TIMEOUT never makes its host fatal. A snoop not answered at the port before cycle s + 2 x SNOOP_TIMEOUT + 3 makes its host fatal with cause 10, with the fatal cycle no later than that cycle. An answer between these bounds may or may not avoid the timeout. SNOOP_TIMEOUT 0 disables the check. The bounds allow each host two counts of outstanding snoops, one per period of SNOOP_TIMEOUT cycles, in place of a timer per snoop. A snoop outstanding when a COMMIT changes SNOOP_TIMEOUT may be judged by either value, counting from the cycle it left the port or from the cycle in which the new value applies. A snoop that has not left the port counts as a waiting response for RSP_TIMEOUT.

Capture and replay
------------------

Given the filter's state at the start, every snoop, victim and memory command follows from the commit sequence, because an answer carries data only when the filter says that the host owns the line. Both runs therefore start from an empty filter. The start drain of a capture walks every filter after the channel's last pre-cut commit and evicts every line (see Start), and a replay start does the same before its first record (see Replay). These evictions are not logged or matched, so a replay needs memory as the capture's start walk left it (see Replay). Every later eviction commit is logged and replayed in its logged place, and a replayed record matches only the head of the named host or the oldest victim.

While capture runs or a channel replays, a commit that waits for answers or for the B of an earlier command of its own holds strict issue on its channel, and snoops and owner transfers then lower the channel's throughput. A capture in which a host became fatal or a coherent release ran cannot in general be replayed past that point, because their walks cannot be reproduced, and the replay then diverges or times out. The walk of a host that becomes fatal during replay makes victims that no record names, so the eviction requester cannot commit them under the replay gate. When the walk needs a slot that only their evictions would free, it pauses until the replay ends, and such a replay in general diverges or times out.

Builds without the filter
-------------------------

With COHERENT 0 the filters, victim buffers, owner slots, reverse map and eviction requesters are left out, and no extent can be coherent. An add with EXT_ENTRY.coherent set is refused with COHERENT_BUSY. RDS, RDO, WB and EVC get ERR 6 on a valid entry and ERR 1 otherwise. No snoop is sent, and every answer makes its host fatal with cause 8. The outputs ``pool_host_rsp_line_o`` and ``pool_host_rsp_snoop_id_o`` are 0. EVICT_RESERVE is not part of the sum of reserves, BUILD.coherent reads 0, STATUS.clearing stays 0, and SNOOP_TIMEOUT, SNOOP_TIMEOUTS, EVICT_RESERVE, WALK_STATUS and the filter blocks are unmapped. Every other behaviour is that of a block with COHERENT 1 and no coherent extent.

Departures from the architecture plan
-------------------------------------

This specification differs from the section Coherent sharing of the architecture plan (Edgerton-PMC architecture) in the following points, or settles a rule that the plan leaves open.

* On a coherent line a predecessor wakes its successor as on any other line, when its response joins its host's ready list, instead of when the response has moved to staging, and snoops keep their order with the responses in the ready list of each (channel, host) pair. With the wake at staging, a host that withheld response credits held other hosts' lines: its stale EVC, whose CMP could not enter its full staging FIFO, held another host's RDO of the line, which held the owner slots of a third host and so every later commit that snooped that host.
* Only RDS and RDO heads reserve a victim slot and are held for one, instead of every coherent grant, because no other opcode can make a victim. The slot is judged at the pick, counting the reservations of every earlier pick, because a flag registered in the cycle before let two picks of one host take its last free slot.
* A victim keeps its slot until its eviction has completed, not only until the eviction's F3. The evictions in flight on a channel then never outnumber its victim slots, so a host that thrashes the filter cannot take every eviction entry and hold the other hosts' victims behind its own.
* An owner whose RDS or RDO was answered with ERR 4 or 5 answers snoops with poison set until it has written the whole line, because it holds no valid data and an answer without poison would put stale data in memory unmarked.
* A WB by a holder that does not own removes it from the holders. Such a WB was sent before a snoop downgraded the host, which answered from the WB's data, so the host no longer holds the line.
* An RDS or RDO by the line's owner leaves the line owned and reads memory, because the pool cannot take the owner's data without snooping the requester itself.
* An EVC by the owner removes it and writes nothing. The owner must keep the line's data until the CMP, because a snoop committed before the EVC still expects data.
* Evictions made by the start walk of a capture or replay are neither logged nor matched, because they come before the first logged commit.
* A release of a coherent mapping must name all its owners, because a partial release would leave coherent entries that the reverse map no longer protects.
* Write-back errors are reported to the requester as ERR 4 or 5, and the filter's outcome does not depend on memory responses, because replay must see the same states. A failed write-back is followed by a poison write of the line, because the owner's data is then lost and later readers must not take the old line as valid.
* A walk step reserves its victim slot when it enters F1, any host's for a release, capture or replay start and the fatal host's own for a fatal walk, because the line that the step takes is known only in F2. A fatal host's walk is thereby confined to that host's slots.
* A walk step takes one victim and looks at its set again when a further line qualifies, because the victim buffer takes one victim per lookup, so a walk cannot visit one set per cycle.
* The walk shares the filter lookup with commits by alternation, which keeps half the coherent rate during a walk and bounds the walk's length.
* A walk on a channel whose filter and victim buffer hold no line ends at once. A walk that visited every set idled each channel for FILTER_SETS steps at every capture start, even with an empty filter, which added about 5% to the triggered logging cost.
* The fatal host's walk waits for each of the host's earlier requests to commit or to be rejected by decode, because a rejected request never commits.
* The walk of a coherent release waits for the end of an active replay, because the victims of its walk could never be committed under the replay gate and the release would not end.
* A replay needs memory as each channel's start walk in the capture left it, not as it was at the cut, because the walk's write-backs are not logged and carry the owners' latest data.
* The miss rate of a full filter is also bounded by the owner slots of each host that owns the victims, by the victim slots of each requester, which a victim holds from its miss's pick to its eviction's completion, and by the grant that each eviction takes, which the plan's figure of EVICT_RESERVE over an eviction's life leaves out.
* Snoop timeouts are counted once for the block, in SNOOP_TIMEOUTS, and not in each channel's filter block, because the timeout is judged per host over the snoops of every channel.
* EVICT_RESERVE 0 is used as 1, also in the reserve sum, and its reset value follows a rule for every build, 1 in the formal build.
* The reverse map and the filters are cleared during the map clear after reset, because they are RAMs.
* A request on a coherent extent waits one cycle longer before issue for its snoop plan (see Latency).

Findings of the protocol models
-------------------------------

The rules of this chapter were checked in two Murphi models before the RTL of the filter and of the snoop path, the message model and the filter model (see Protocol models, where each is described with what it leaves out and each counterexample is written as a directed test).

The message model holds two or three hosts with caches, two lines that share a filter set of one way, the eviction requester, the hazard chain, the per-host order of responses and snoops, owner slots, stale WB and EVC, strict issue and a host going fatal. With the rules above it finds no error: a line has one owner or clean sharers, every read returns the latest write, no host receives a message it does not expect and every request is answered. Its configuration in which a response joins its host's order as soon as it is ready is the wake rule of this chapter. It found that the line of a WB in flight answers one snoop with data and no more (see Snoops and answers), that a commit of another host can poison a line whose fatal owner's WB is still queued, which Fatal hosts states as a loss of the fatal host, and that an RDO whose DATA was dropped for a fatal host leaves the line owned by that host, so a verifier accepts a poison write or none (see Fatal hosts). Removing the wake rule with an order that starts at staging, the ordered lane, owner slots in commit order, answers by filter state, the WR's discard of the owner's line, the discard of a stale WB or either rule for fatal hosts gives a counterexample each.

The filter model steps one channel's filter cycle by cycle with its set RAM, the three stages, the victim buffer, the reservations, the eviction commits and every kind of walk, and compares each plan and each state written with a filter that applies the commits one at a time. With the rules above it finds no error, and removing the forwarding of the set word from F3 or from the write of the F1 cycle, the victim-buffer forwarding of an insert, a holder update or a free (DR27), the reservation at the grant or the per-host slots (DR32), the walk's pause, the second look at a set or the clearing of the victim buffer by a fatal walk gives a counterexample each. It found that a commit that reads a lost line from the victim buffer must make its poison write (see Walk), and it settled the replacement pointer's rule (see Filter), the walk's pace of at most one step in two cycles with a further step in the same set for each further victim, and a reservation of the lowest free slot of the host that is released at F3, so one host alone is granted at most two RDS or RDO in three cycles.

Two differences between the models and this chapter remain, each on the safe side of what the models check. The filter model frees a victim slot at its eviction's F3, while this chapter holds it until the eviction completes, which only delays later reservations. The message model holds every coherent head of a host while both its victim slots are taken, while this chapter holds only RDS and RDO, as the filter model does.

Latency
=======

The figures below hold for a block with no queueing, no same-line wait and memory that takes every command at once. A request whose queue head appears in the cycle the entry ahead of it is popped can be picked one cycle earlier, at t+5.

==========================================================  ======
Path                                                        Cycles
==========================================================  ======
message at the port to queue head                           5
queue head to pick, idle queue                              1
pick to commit (registered grant)                           1
commit to AR or AW                                          5
R or B handshake to the response at the port                7
read latency through the block                              19
commit to AR or AW, coherent extent                         6
read latency through the block, coherent extent, no snoop   20
pick to snoop at the port                                   9
pick to CMP at the port, commit without memory access       9
answer at the port to AR or AW                              7
write-back B handshake (OKAY) to the commit's own AR or AW  6
==========================================================  ======

The read latency is the time from a RD at the port to its DATA at the port, less the cycles from the AR handshake to the R handshake, and is the sum of the first five paths. A commit on a coherent extent receives its snoop plan at the end of F3 (p+3), so it reaches the head of the issue list at p+4, one cycle later than on a non-coherent extent. The snoop and answer figures assume that the host holds response credits and that the commit has no predecessor on its line.

A request passes these stages. Cycle t is the cycle in which the message is at the port, and p is its pick cycle.

==========  =====  ============================================================================
Stage       Cycle  Work
==========  =====  ============================================================================
I0          t      message at the port
I1          t+1    registered message, checks, tag set busy, arrival timestamp, map lookup
I2          t+2    map RAM read
I3          t+3    registered map entry checked, channel decoded
I4          t+4    enqueue into the channel header FIFO and, for a write, the data bank
head        t+5    prefetched head flop, eligibility registered from it
pick        p      pick, pop and tracker entry, p is t+6 in an idle queue
H1          p+1    commit, the registered grant, line compared with the CAM
H2          p+2    entry written as youngest, chained or ready
list        p+3    entry at the head of the issue list
issue       p+4    issue register taken by the tracker, write data bank read
S1          p+5    entry fields registered
AR or AW    p+6    command presented with the entry as ID, a write's W at the earliest
==========  =====  ============================================================================

A response returns through these stages. Cycle r is the cycle of the R or B handshake.

==========  =====  ============================================================================
Stage       Cycle  Work
==========  =====  ============================================================================
R or B      r      handshake
complete    r+1    registered beat, read data buffer written, hazard completion
ready       r+2    entry joins its host's ready list on the channel
move        r+3    host picked on the channel, read data buffer read
free        r+4    entry freed, response fields read
staging     r+5    response in the (channel, host) staging FIFO, picked, credit taken
select      r+6    source selected, response register loaded
port        r+7    response at the port, tag released
==========  =====  ============================================================================

In the move stage a channel picks one host among those that have a response or snoop listed and a free staging entry. The hosts with a snoop listed and the hosts short of tags form a first group, and the pick is made within the first group whenever one of its hosts can be picked. After 8 picks in a row from the first group, each made while a host outside the group also had a response listed and a free staging entry, the next pick is made among all hosts. Among the hosts picked from, those whose list head is the oldest on the channel and those with a snoop listed go first, and round robin decides among them. The oldest head is taken over every host with a response listed, with the ages of the cycle before the pick, kept modulo 256 cycles.

A host is short of tags in the pick of cycle p when its outstanding count (see Tags and outstanding requests) was at least 112 in cycle p-2. The comparison is registered in the host's ingress and again in each channel. Such a host is close to its limit of 128, and every cycle that its responses wait in a list takes rate from it, whereas the arbiter sets the rates of the other hosts. A host whose responses wait gains outstanding requests until it joins the group, and the pause bounds the wait of a host outside it. The oldest-first order keeps a host that takes a large part of a channel's responses from waiting a round of the other hosts for each response while its tags are held.

Protocol models
===============

.. include:: protocol_models.rst
