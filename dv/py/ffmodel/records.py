"""Cell records, completion records and soft-bit bytes."""

from . import jobs

WORDS = 16
FULL = 0xFFFF_FFFF
CELL, COMPLETION = 1, 2
COUNT_MAX = 65535


def _saturate(value):
    return min(COUNT_MAX, value)


def completion_record(job, counts, status=None):
    """Completion words and masks; status defaults to the one the descriptor decoded to."""
    values = [0] * WORDS
    masks = [FULL] * WORDS
    status = job.status if status is None else status
    values[0] = COMPLETION | (status << 4) | (job.job_id << 16)
    values[1] = _saturate(counts["created"]) | _saturate(counts["reported"]) << 16
    values[2] = _saturate(counts["failed"]) | _saturate(counts["duplicate"]) << 16
    values[3] = _saturate(counts["dropped"]) | _saturate(counts["aborted"]) << 16
    values[4] = _saturate(counts["retired"]) | _saturate(counts["skipped"]) << 16
    # END_TIME depends on cycle timing
    masks[5] = 0
    masks[6] = 0xFFFF_0000
    values[7] = job.ring_index
    return values, masks


def cell_record(job, cand, out, timing, meas, result_index):
    """Record words and masks; meas holds rsrp, rssi, sinr and count, each None when unknown."""
    sync = out["sync"]
    dem = out["demod"]
    ident = out["sss"]
    det = out["dmrs"]
    values = [0] * WORDS
    masks = [FULL] * WORDS
    issb = det["issb"]
    lmax = job.lmax
    if cand.ssb_index_known:
        ssb_index, index_full = cand.ssb_index, 1
    elif lmax == 4:
        ssb_index, index_full = issb & 3, 1
    elif lmax == 8:
        ssb_index, index_full = issb, 1
    else:
        ssb_index, index_full = issb, 0
    half_frame = (issb >> 2) & 1 if lmax == 4 else 0
    slot = cand.extra.get("slot")
    point = cand.extra.get("point")
    raster_point = point.number if job.job_type == jobs.INITIAL and point is not None else 0
    count = meas.get("count")
    values[0] = CELL | (job.job_id << 16)
    values[1] = (ident["nid"] | (ssb_index & 0x3F) << 10 | index_full << 16 | half_frame << 17
                 | issb << 18 | (slot or 0) << 21 | min(255, count or 0) << 24)
    if slot is None:
        masks[1] &= ~(0x7 << 21)
    if count is None:
        masks[1] &= ~(0xFF << 24)
    values[2] = timing & FULL
    values[3] = (timing >> 32) & 0xFFFF
    values[4] = (sync["cfo"] + det["residual_cfo"]) & FULL
    for word, shift, key in ((5, 0, "rsrp"), (5, 16, "rssi"), (6, 0, "sinr")):
        if meas.get(key) is None:
            masks[word] &= ~(0xFFFF << shift)
        else:
            values[word] |= (meas[key] & 0xFFFF) << shift
    values[7] = sync["pss_quality"] | ident["sss_metric"] << 16
    values[8] = det["dmrs_metric"] | dem["pss_metric"] << 16
    values[9] = result_index | (raster_point & 0xFFFF) << 16
    values[10] = ident["second_nid1"] | ident["second_valid"] << 9 | ident["second_metric"] << 16
    return values, masks


def soft_bytes(soft):
    """864 soft values as the bytes written to memory."""
    return [int(value) & 0xFF for value in soft]


def status_name(status):
    return {jobs.STATUS_DONE: "done", jobs.STATUS_ABORTED: "aborted", jobs.STATUS_MALFORMED: "malformed",
            jobs.STATUS_UNSUPPORTED: "unsupported", jobs.STATUS_BUS_ERROR: "bus error"}[status]
