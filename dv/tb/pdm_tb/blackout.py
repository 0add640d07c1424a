# =============================================================================
# blackout.py : blackout meter on the PHY command streams
# =============================================================================

from . import spec

TRAFFIC = ("ACT", "RD", "WR")
FIELD_FSP_WR = 6
FIELD_FSP_OP = 7


# -----------------------------------------------------------------------------
# Meter
# -----------------------------------------------------------------------------
class BlackoutMeter:
    """One record per change of the operating FSP slot seen on the commands.

    A change opens with the first FSP-OP MRW that moves a rank to the other
    slot. Later FSP-OP MRWs join it until ACT, RD or WR is issued or a rank
    already moved in this change is written again, which opens the next
    change (the write-back of an abort). Every record of a blackout is closed
    by the first ACT, RD or WR after it. Commands come with the time of the
    rising edge that launched them, in ns. Record times are rising edges in
    ns and cycles the env cycle() at those edges.

    A slot holds a set point once every rank in use has all six fields of
    that set point in it. VREF_CA is the trained code of a rank whose
    results are TRAINED, given by expect_vref, and the register default
    otherwise.
    """

    def __init__(self, timeline, clocked_sp, channels=2, ranks=2,
                 tfc_ns=None):
        self.timeline = timeline
        self.clocked_sp = clocked_sp
        self.channels = channels
        self.ranks = ranks
        self.tfc_ns = tfc_ns or spec.tfc_ns
        self.records = []
        self.ignore_vref_dq = False
        self.reset()

    def reset(self):
        """Device reset: slot 0 operates, nothing is written and the
        training results are cleared."""
        self.trained = {}
        self.fsp_wr = {}
        self.fsp_op = {}
        self.slots = {}
        for channel in range(self.channels):
            for rank in range(self.ranks):
                self.fsp_wr[channel, rank] = 0
                self.fsp_op[channel, rank] = 0
                self.slots[channel, rank] = [{}, {}]
        self.last_traffic = None
        self.current = None
        self.moved = set()
        self.waiting = []

    # -------------------------------------------------------------------------
    # Slot contents from the MRW stream
    # -------------------------------------------------------------------------
    def expect_vref(self, sp, channel, rank, code):
        """Trained VREF(CA) of a rank at sp, None while it is not TRAINED."""
        if code is None:
            self.trained.pop((sp, channel, rank), None)
        else:
            self.trained[sp, channel, rank] = code & 0x7F

    def set_point_fields(self, sp, channel, rank):
        values = spec.mr_values(sp)
        fields = {field: values[field][rank] for field in spec.MR_FIELDS}
        code = self.trained.get((sp, channel, rank))
        if code is not None:
            fields["VREF_CA"] = code
        return fields

    def slot_holds(self, slot):
        # DQ training sweeps VREF(DQ) in the operating slot, so with the DQ
        # model on the slot is named by its other fields
        def fields(values):
            if not self.ignore_vref_dq:
                return values
            return {name: value for name, value in values.items() if name != "VREF_DQ"}

        for sp in range(len(spec.SET_POINTS)):
            if all(fields(self.slots[key][slot]) == fields(self.set_point_fields(sp, *key))
                   for key in self.slots):
                return sp
        return None

    # -------------------------------------------------------------------------
    # Commands
    # -------------------------------------------------------------------------
    def launch_cycle(self, time_ns):
        return self.timeline.cycle(round(time_ns * 1000))

    def command(self, channel, time_ns, name, rank=0, mrf=0, mrv=0):
        if name in TRAFFIC:
            cycle = self.launch_cycle(time_ns)
            for record in self.waiting:
                self._close(record, cycle)
            self.waiting = []
            self.current = None
            self.moved = set()
            self.last_traffic = cycle
            return
        if name != "MRW":
            return

        key = (channel, rank)
        if mrf == FIELD_FSP_WR:
            self.fsp_wr[key] = mrv & 1
        elif mrf < len(spec.MR_FIELDS):
            field = spec.MR_FIELDS[mrf]
            self.slots[key][self.fsp_wr[key]][field] = mrv
        elif mrf == FIELD_FSP_OP:
            self._fsp_op(key, time_ns, mrv & 1)

    def _fsp_op(self, key, time_ns, slot):
        cycle = self.launch_cycle(time_ns)
        if slot != self.fsp_op[key]:
            if self.current is None or key in self.moved:
                self._open(key, cycle, slot)
            self.moved.add(key)
            self.fsp_op[key] = slot
        if self.current is not None:
            self.current["cycle_fspop"] = cycle
            self.current["t_fspop"] = self.timeline.rise_ps(cycle) / 1000

    def _open(self, key, cycle, slot):
        new_sp = self.slot_holds(slot)
        start = None if self.last_traffic is None else self.last_traffic + 1
        record = {
            "old_sp":            self.clocked_sp(),
            "new_sp":            new_sp,
            "t_start":           None,
            "t_fspop":           None,
            "t_end":             None,
            "tfc_ns":            float(self.tfc_ns(new_sp)),
            "edges_total":       None,
            "edges_outside_tfc": None,
            "cycle_start":       start,
            "cycle_fspop":       cycle,
            "cycle_end":         None,
        }
        if start is not None:
            record["t_start"] = self.timeline.rise_ps(start) / 1000
        self.current = record
        self.moved = set()
        self.records.append(record)
        self.waiting.append(record)

    def _close(self, record, cycle):
        record["cycle_end"] = cycle
        record["t_end"] = self.timeline.rise_ps(cycle) / 1000
        start = record["cycle_start"]
        if start is None:
            return
        low = self.timeline.rise_ps(record["cycle_fspop"])
        high = low + round(record["tfc_ns"] * 1000)
        outside = 0
        for count in range(start, cycle):
            edge = self.timeline.rise_ps(count)
            if edge < low or edge > high:
                outside += 1
        record["edges_total"] = cycle - start
        record["edges_outside_tfc"] = outside
