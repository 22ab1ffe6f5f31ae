========================
Messages Datasheet
========================

1 Design
========

The message unit (``frp_msg``) turns received messages into INTx levels, PME status and error pulses. The inbound bridge passes each message on ``msg_valid_i`` and ``msg_i`` after every earlier posted TLP has retired, so the unit acts on a message in the cycle it arrives. It is one module of flops with no queue and no backpressure, and a message is taken every cycle.

A message is recognised by Type[4:3] of its first header DW and decoded by its Message Code (header byte 7). Codes other than those in the table below are ignored, because the TLP checker already dropped those a root port does not accept.

2 Actions
=========

The following table gives the action for each code.

==========================  =========  ========================================================
Message                     Code       Action
==========================  =========  ========================================================
Assert_INTA to INTD         20h-23h    Sets ``intx_o`` bit 0 to 3 while DL_Up is high
Deassert_INTA to INTD       24h-27h    Clears ``intx_o`` bit 0 to 3
ERR_COR                     30h        ERR_MSG_COR pulse on ``err_o``
ERR_NONFATAL                31h        ERR_MSG_NONFATAL pulse on ``err_o``
ERR_FATAL                   33h        ERR_MSG_FATAL pulse on ``err_o``
PM_PME                      18h        Sets ``pme_o``
==========================  =========  ========================================================

All outputs are registered and change in the cycle after the message.

3 State
=======

The following table gives the registers.

============  =====  ==============  ===================================================
Register      Bits   Reset           Cleared by
============  =====  ==============  ===================================================
INTx levels   4      0               Deassert message, DL_Up low, ``ctm_i.clear``
PME status    1      0               ``pme_clear_i``
Error pulses  3      0               Next cycle
============  =====  ==============  ===================================================

The INTx levels are held at zero for as long as DL_Up is low, not only cleared when it falls. An Assert_INTx that the bridge passes after the link went down therefore leaves no pin asserted. A PM_PME that arrives in the cycle of ``pme_clear_i`` sets the status again, so the event is not lost. PME status is kept through containment, since it is status for software.

4 Checks
========

Assertions check that the levels are zero after a cycle with DL_Up low, that a level changes only on a message, DL_Up low or a clear, that PME status holds until cleared, and that the unit drives no other ``err_o`` bit.
