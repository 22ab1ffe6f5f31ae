# =============================================================================
# lc_model.py : VC1 flow control model of link control
# =============================================================================

"""Expected VC1 outputs of link control for a recorded trace.

A trace holds one entry per cycle with the inputs driven in that cycle and
the outputs sampled before its closing clock edge. Registered outputs of
cycle t+1 follow from the inputs and the state of cycle t.

The rules are those of the Interface Specification, section 4.1 and 4.2,
applied to VC1 as the second virtual channel addendum asks: FC_INIT1 starts
once VC1 is enabled and VC0 is in DL_Active, FC_INIT1 ends at the end of an
InitFC set once InitFC1 or InitFC2 of all three VC1 types was received in
it, and FC_INIT2 ends under the four conditions of the VC0 entry to
DL_Active. LinkUp loss, containment and any exit from DL_Active take VC1 out
of use at the edge that leaves DL_Active, and a cleared enable at the next
edge. Link control's own timing conventions are those of its datasheet: the
state and every report are registered, and VC1 starts at the edge after the
first cycle in which both conditions hold. The state given to the register
block leaves VC_OFF in that first cycle and returns to it in the cycle that
the enable or DL_Active is lost.
"""

VC_OFF, VC_INIT1, VC_INIT2, VC_READY = range(4)
DL_INACTIVE, DL_INIT1, DL_INIT2, DL_ACTIVE = range(4)
FC_KIND_UPDATE, FC_KIND_INIT1, FC_KIND_INIT2 = 0b10, 0b01, 0b11
MPS_128, MPS_256, MPS_512 = range(3)
INIT_KINDS = (FC_KIND_INIT1, FC_KIND_INIT2)
HDR_HALF = 128
DATA_HALF = 2048
MIN_PAYLOAD_CREDITS = 8


def initfc_bad(fc_type, hdr, data):
    """An initial value that the table of section 4.2 reports as FCPE."""
    least = 1 if fc_type == 1 else MIN_PAYLOAD_CREDITS
    return hdr > HDR_HALF or (data != 0 and (data < least or data > DATA_HALF))


def payload_limit(data, setting):
    """Largest of 128, 256 and 512 bytes that the initial data credits carry, within the setting."""
    if data == 0 or data >= 512 // 16:
        fits = MPS_512
    elif data >= 256 // 16:
        fits = MPS_256
    else:
        fits = MPS_128
    return min(fits, setting)


class Vc1Model:
    def __init__(self):
        self.errors = []
        self.ready_entries = 0
        self.states = set()

    def check(self, trace):
        state = VC_OFF
        recorded = [None] * 3
        fi2 = sent2 = False
        for t in range(len(trace) - 1):
            now, nxt = trace[t], trace[t + 1]
            self._check_now(t, now, state)
            set_idle = not now["init_req"] or now["initfc_sent"]
            live = now["vc1_en"] and now["dl_state"] == DL_ACTIVE and nxt["dl_state"] == DL_ACTIVE
            if not live:
                new = VC_OFF
            elif state == VC_OFF:
                new = VC_INIT1
            elif state == VC_INIT1:
                new = VC_INIT2 if all(r is not None for r in recorded) and set_idle else VC_INIT1
            elif state == VC_INIT2:
                new = VC_READY if fi2 and sent2 and now["link_up"] and set_idle else VC_INIT2
            else:
                new = VC_READY
            self._check_status(t, now, state, live)

            if state == VC_OFF:
                recorded = [None] * 3
            elif state == VC_INIT1:
                for fc_type, fc in enumerate(now["rx_fc"][1]):
                    if fc is not None and recorded[fc_type] is None and fc[0] in INIT_KINDS:
                        recorded[fc_type] = (fc[1], fc[2])

            event = now["vc1_tlp_seen"] or any(fc is not None and fc[0] in (FC_KIND_INIT2, FC_KIND_UPDATE)
                                               for fc in now["rx_fc"][1])
            if new != VC_INIT2:
                fi2 = sent2 = False
            elif state == VC_INIT2:
                fi2 = fi2 or event
                sent2 = sent2 or (now["init_req"] and now["initfc_sent"])

            self._check_next(t + 1, now, nxt, state, new, recorded, trace[t - 1] if t else None)
            if new == VC_READY and state != VC_READY:
                self.ready_entries += 1
            state = new
            self.states.add(state)
            if len(self.errors) >= 12:
                break
        return self.errors

    def _check_now(self, t, now, state):
        in_init = state in (VC_INIT1, VC_INIT2)
        if now["vc1_state"] != state:
            self.errors.append(f"cycle {t}: vc1_state {now['vc1_state']}, expected {state}")
        if now["initfc_vc"] != int(in_init):
            self.errors.append(f"cycle {t}: initfc_vc {now['initfc_vc']} with VC1 in state {state}")
        phase2 = now["dl_state"] == DL_INIT2 or state == VC_INIT2
        if now["initfc_phase2"] != int(phase2):
            self.errors.append(f"cycle {t}: initfc_phase2 {now['initfc_phase2']}, expected {int(phase2)}")
        if now["init_req"] and not (now["dl_state"] in (DL_INIT1, DL_INIT2) or in_init):
            self.errors.append(f"cycle {t}: InitFC requested in DL state {now['dl_state']}, VC1 state {state}")

    def _check_status(self, t, now, state, live):
        """The register view takes the enable and the exit from DL_Active in their own cycle."""
        if not live:
            want = VC_OFF
        elif state == VC_OFF:
            want = VC_INIT1
        else:
            want = state
        if now["vc1_status"] != want:
            self.errors.append(f"cycle {t}: vc1_status {now['vc1_status']}, expected {want}")

    def _check_next(self, t, now, nxt, state, new, recorded, before):
        valid = new == VC_READY and state != VC_READY
        if nxt["partner_valid"][1] != int(valid):
            self.errors.append(f"cycle {t}: partner_fc_valid[1] {nxt['partner_valid'][1]}, expected {int(valid)}")
        if valid and nxt["partner_fc"][1] != [tuple(r) for r in recorded]:
            self.errors.append(f"cycle {t}: partner_fc[1] {nxt['partner_fc'][1]}, recorded {recorded}")
        if state == VC_READY and new == VC_READY:
            want = (payload_limit(recorded[0][1], now["mps"]), payload_limit(recorded[2][1], now["mps"]))
        else:
            want = (MPS_128, MPS_128)
        if nxt["tx_mps"][1] != want:
            self.errors.append(f"cycle {t}: tx_mps[1] {nxt['tx_mps'][1]}, expected {want}")
        busy = before is not None and before["vc1_en"] and not now["vc1_en"] and not before["vc1_idle"]
        if nxt["err_vc_disable"] != int(busy):
            self.errors.append(f"cycle {t}: VC_DISABLE count {nxt['err_vc_disable']}, expected {int(busy)}")
        fcpe = 0
        for slot in now["slots"]:
            vc, kind, fc_type, hdr, data = slot
            checked = state in (VC_INIT1, VC_INIT2) if vc == 1 else now["dl_state"] in (DL_INIT1, DL_INIT2)
            if checked and kind in INIT_KINDS and initfc_bad(fc_type, hdr, data):
                fcpe += 1
        if nxt["err_fcpe"] != fcpe:
            self.errors.append(f"cycle {t}: FCPE count {nxt['err_fcpe']}, expected {fcpe}")
