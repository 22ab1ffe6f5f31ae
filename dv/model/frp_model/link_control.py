# =============================================================================
# link_control.py : DL_Init timeout, retrain request and link-disable
# =============================================================================

from dataclasses import dataclass, field

ERR_INIT_TO = 7
INIT_TIMEOUT_MASK = 0x00FF_FFFF

RETRAIN, DISABLE = "retrain", "disable"


@dataclass
class Period:
    """One DL_Init, from its entry to DL_Active, LinkUp low or link-disable."""

    entry: int
    end: int = None
    pending: int = None
    expiries: list = field(default_factory=list)


class InitTimeout:
    """DL_Init timeout escalation of link control, in clock edges.

    The timer is loaded at the entry to DL_Init and runs across both
    FC_INIT stages. The first expiry of a DL_Init pulses the retrain request
    and loads the timer again. The second expiry, with the link still in
    DL_Init, raises link-disable and ends the DL_Init. Leaving DL_Init for
    DL_Active or on LinkUp lost ends the period, and the next DL_Init starts
    again from a first expiry. A timeout of 0 never expires. ERR_INIT_TO
    counts every expiry.

    While the entry to DL_Active is pending (FI2 set, an InitFC2 set sent,
    LinkUp high) an expiry due is held. The entry then drops it, and a LinkUp
    loss takes it at the edge at which LinkUp is sampled low.
    """

    def __init__(self, timeout):
        self.timeout = timeout & INIT_TIMEOUT_MASK
        self.periods = []

    @property
    def current(self):
        if self.periods and self.periods[-1].end is None:
            return self.periods[-1]
        return None

    def enter(self, cycle):
        """DL_Init entered at cycle, after a rising LinkUp."""
        self.close(cycle)
        self.periods.append(Period(cycle))

    def close(self, cycle, loss=False):
        """DL_Init left at edge cycle, where an expiry due is not taken.

        For a LinkUp loss, LinkUp was sampled low at edge cycle - 1, where a
        held expiry is taken.
        """
        period = self.current
        if period is None:
            return
        self._expire(period, cycle)
        if loss and period.end is None and period.pending is not None:
            held = self._due(period)
            if held is not None and held < cycle:
                self._take(period, cycle - 1)
        period.end = cycle

    def pend(self, cycle):
        """The entry to DL_Active is pending from edge cycle on."""
        period = self.current
        if period is None:
            return
        self._expire(period, cycle + 1)
        if period.end is None and period.pending is None:
            period.pending = cycle

    def advance(self, cycle):
        """Take every expiry due before cycle in the open DL_Init."""
        period = self.current
        if period is not None:
            self._expire(period, cycle)

    def _due(self, period):
        if not self.timeout or len(period.expiries) >= 2:
            return None
        return period.entry + self.timeout * (len(period.expiries) + 1)

    def _take(self, period, edge):
        kind = RETRAIN if not period.expiries else DISABLE
        period.expiries.append((edge, kind))
        if kind == DISABLE:
            period.end = edge

    def _expire(self, period, before):
        while period.end is None:
            due = self._due(period)
            if due is None or due >= before:
                return
            # held while the entry is pending
            if period.pending is not None and due > period.pending:
                return
            self._take(period, due)

    def events(self):
        """(cycle, kind) of every expiry taken, in order."""
        return [event for period in self.periods for event in period.expiries]

    def retrains(self):
        return [cycle for cycle, kind in self.events() if kind == RETRAIN]

    def disables(self):
        return [cycle for cycle, kind in self.events() if kind == DISABLE]

    def error_count(self):
        """Events of ERR_INIT_TO, one for each expiry."""
        return len(self.events())

    def next_due(self):
        """Cycle and kind of the next expiry of the open DL_Init, or None."""
        period = self.current
        if period is None or self._due(period) is None:
            return None
        return self._due(period), RETRAIN if not period.expiries else DISABLE


def disable_at_reset(link_up):
    """Link-disable rises as reset ends when LinkUp is already high."""
    return bool(link_up)


# =============================================================================
# Pin timing
# =============================================================================

# LinkUp driven after edge c is first sampled at edge c + 1, and DL_Init
# begins at edge c + 2. An expiry at edge e is skipped when LinkUp was
# sampled low at edge e - 1, so a LinkUp drop driven after edge c stops the
# expiries from edge c + 2 on. An output loaded at edge e is read after
# edge e + 1.
ENTRY_EDGES = 2
LOSS_EDGES = 2
READ_EDGES = 1


def pin_schedule(timeout, link_events, dl_up_events, until, pending=()):
    """The model run on the LinkUp and DL_Up changes seen at the pins.

    link_events holds (cycle, True or False) for each LinkUp change driven
    after that edge, and dl_up_events (cycle, level) for each DL_Up change
    read after that edge. Other entries are skipped. pending holds the edges
    from which the test knows the entry to DL_Active to be pending. Expiry
    cycles are given as the cycle after whose edge the output is read high,
    up to until.
    """
    model = InitTimeout(timeout)
    changes = []
    for cycle, event in link_events:
        if event is True:
            changes.append((cycle + ENTRY_EDGES, "enter"))
        elif event is False:
            changes.append((cycle + LOSS_EDGES, "loss"))
    for cycle, level in dl_up_events:
        if level:
            changes.append((cycle - READ_EDGES, "close"))
    changes.extend((cycle, "pend") for cycle in pending)
    for cycle, action in sorted(changes):
        if action == "enter":
            model.enter(cycle)
        elif action == "pend":
            model.pend(cycle)
        else:
            model.close(cycle, loss=action == "loss")
    model.advance(until - READ_EDGES + 1)
    return model


def pin_events(model):
    """(cycle, kind) of each expiry as the testbench reads its output."""
    return [(edge + READ_EDGES, kind) for edge, kind in model.events()]
