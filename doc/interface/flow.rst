Flow table
==========

The flow table holds the applied flow rules and extractor profiles and the TCP
stream state of every rule. It serves one lookup per cycle for the eight
parsers and takes their TCP state write-backs. Every answer appears exactly
seven cycles after its request is accepted, so answers to one port come back in
request order.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Type
     - Description
   * - ``tb_i``
     - in
     - ``klt_tb_out_t``
     - boundary pulse and token (``boundary``, ``token.apply``, ``token.key``)
   * - ``rules_i``, ``profiles_i``
     - in
     - ``klt_rule_t`` x 64, ``klt_profile_t`` x 8
     - applied rule set from the registers
   * - ``apply_now_i``
     - in
     - 1
     - apply-now pulse, high in the first cycle of the new applied set
   * - ``watermark_i``
     - in
     - key per port
     - smallest key that the port can still commit
   * - ``req_valid_i``, ``req_ready_o``, ``req_i``
     - in, out, in
     - per port, ``klt_lookup_req_t``
     - lookup requests
   * - ``rsp_valid_o``, ``rsp_o``
     - out
     - one-hot per port, ``klt_lookup_rsp_t``
     - answers, shared data
   * - ``wb_valid_i``, ``wb_ready_o``, ``wb_i``
     - in, out, in
     - per port, ``klt_tcp_wb_t``
     - TCP state write-backs

Lookups
-------

A request is accepted in a cycle in which both ``req_valid_i`` and
``req_ready_o`` of its port are high. At most one ``req_ready_o`` is high per
cycle, and only for a port whose ``req_valid_i`` is high, so ``req_ready_o``
depends on ``req_valid_i`` in the same cycle. A port keeps its request valid
until it is accepted. The ports are served round robin: the first requesting
port at or after the one following the last port served wins. With all eight
ports requesting, each is served once every eight cycles. While ``rst_ni`` is
low no request is accepted.

A request accepted in cycle t is answered in cycle t + 7 with ``rsp_valid_o``
high for its port alone. The ``port`` field of the request is ignored and the
answer carries the number of the port that was served.

A rule matches a request when all of the following hold. The lowest-numbered
matching rule wins. In the reduced configuration only rules 0 to 15 take part.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Rule field
     - Condition
   * - ``valid``
     - is 1
   * - ``port_mask``
     - the bit of the requesting port is 1
   * - ``vlan_en``, ``vlan_id``
     - when ``vlan_en`` is 1, the request has ``vlan_valid`` = 1 and an equal
       ``vlan_id``
   * - ``src_ip``, ``src_plen``
     - the top ``src_plen`` bits of the addresses are equal (0 matches any
       address, 32 or more compares all 32 bits)
   * - ``dst_ip``, ``dst_plen``
     - likewise for the destination
   * - ``proto``
     - equals the request's protocol
   * - ``sport_en``, ``sport``
     - when ``sport_en`` is 1, the source ports are equal
   * - ``dport_en``, ``dport``
     - when ``dport_en`` is 1, the destination ports are equal

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Answer field
     - Value
   * - ``port``
     - the port served
   * - ``hit``
     - a rule matched
   * - ``rule``
     - the winning rule, 0 on a miss
   * - ``gen``
     - the rule's generation, 0 on a miss
   * - ``action``
     - the rule's action, 0 on a miss
   * - ``profile``
     - extractor profile ``action.profile`` of the same rule set, 0 on a miss or
       for a profile number beyond the configuration
   * - ``tcp``
     - for a hit with protocol 6, the TCP stream state of the rule and of the
       generation in ``gen``, otherwise 0; a state with ``valid`` = 0 is
       reported as all zero

TCP state and write-backs
-------------------------

Every rule has an 8-bit generation and a TCP stream state for it, both 0
after reset. While an outgoing set is kept (see below), a rule that changed at
the apply also keeps the state of its outgoing generation. A write-back is
accepted when ``wb_valid_i`` and ``wb_ready_o`` of its port are high, one per
cycle, round robin in the same way as lookups. A write-back replaces the whole
state of rule ``wb.rule`` for generation ``wb.gen`` when that is the rule's
current generation, or its outgoing generation while the outgoing set is kept.
Otherwise it is dropped without any indication.

A lookup accepted in cycle t sees exactly the write-backs accepted in cycles
before t. A write-back accepted in the same cycle as the lookup, or later, is
not seen, so a parser that must see its own write-back waits at least one
cycle before requesting. Write-backs to one rule take effect in the order in
which they were accepted.

Rule sets at an apply
---------------------

The applied set on ``rules_i`` and ``profiles_i`` changes in the cycle after
a boundary pulse with ``token.apply`` = 1, and the pulse is high in cycle P.
From then on the table
keeps the set that was applied before, the outgoing set, and answers a
lookup whose key precedes the boundary key ``token.key`` (difference modulo
2^32 negative) from the outgoing set and every other lookup from the applied
set. A lookup accepted before cycle P is always answered from the outgoing
set, which is correct because no frame that starts at or after the boundary
can be looked up that early. Rule, action and profile of one answer
always come from one set.

The outgoing set is released once every port's watermark is at or after the
boundary key (difference modulo 2^32 not negative) and no lookup answered from
it is still in flight. The release takes at least four cycles after the
boundary pulse. A further applying boundary before the release replaces the
outgoing set with the set applied at that moment.

A rule whose definition changed at the apply (any field of ``klt_rule_t``, or
any field of the profile that its new action names) gets generation + 1
(modulo 256), and its new generation starts with a TCP state with ``valid`` =
0. Unchanged rules keep their generation and state.

The outgoing generation of a changed rule (the current one minus 1) keeps its
state until the outgoing set is released. A lookup answered from the outgoing
set on a changed rule carries the outgoing generation and the state of that
generation, which holds every write-back of it accepted before the lookup,
whether accepted before or after the apply. A lookup answered from the applied
set carries the new generation and sees only write-backs of the new
generation. The two states of the rule never mix. Once the outgoing set is
released, write-backs of the outgoing generation are dropped.

For example, a TCP session of rule 9 has a cut message in its committed state
(generation 4) when rule 9 changes at a boundary with key K. A segment of that
session with a key before K is answered with generation 4 and the committed
state with the carry, completes the message, and its write-back updates the
state of generation 4. A segment with a key at or after K is answered with
generation 5 and ``tcp`` = 0, whatever generation 4 holds by then.

Apply-now
---------

When ``apply_now_i`` is high (cycle N), the applied set changes at once and any
outgoing set is released. Every lookup accepted before cycle N and answered
after it is answered with ``hit`` = 0. Lookups accepted in cycle N or later use
the new set. Every rule gets generation + 1 and a TCP state with ``valid`` = 0,
whether or not it changed, so write-backs of earlier lookups are dropped.
