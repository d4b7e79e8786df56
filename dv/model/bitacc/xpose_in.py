def accept(superframes, s_max):
    """superframes: dicts in sof order with s_half, bps_m, sof_cycle, eof_cycle, abandoned, first_after_lock and cfg.

    Sets 'accepted' and 'drop_reason' on each, moves first_after_lock from a dropped superframe to the next accepted
    one, moves the load requests past dropped and abandoned ones, and returns the accepted ones that were completely
    written."""
    previous = None
    previous_halved_drop = False
    last_complete = None
    carry = False
    loads = (0, 0)
    for frame in superframes:
        reason = None
        # after a long enough loss the first superframe of a lock meets nothing of the previous one
        exempt = bool(frame.get("first_after_lock")) and (
            last_complete is None or frame["sof_cycle"] - (last_complete["eof_cycle"] + 1) >= s_max)
        if exempt:
            pass
        elif previous is not None and (frame["s_half"] != previous["s_half"] or frame["bps_m"] != previous["bps_m"]):
            reason = "commit"
        elif previous_halved_drop:
            reason = "halved"
        elif (frame["s_half"] and last_complete is not None and not last_complete["s_half"]
              and frame["sof_cycle"] - (last_complete["eof_cycle"] + 1) < s_max):
            reason = "busy"

        previous_halved_drop = (reason == "commit" and frame["s_half"] == 1 and previous["s_half"] == 0)
        frame["accepted"] = reason is None
        frame["drop_reason"] = reason

        # the first superframe after a lock hands its flag on when it is dropped
        if frame["accepted"]:
            frame["first_after_lock"] = bool(frame.get("first_after_lock")) or carry
            carry = False
        elif frame.get("first_after_lock"):
            carry = True

        # load requests go on to the next accepted superframe and take its values
        cfg = frame.get("cfg")
        own = (cfg.iq_load, cfg.skew_load) if cfg is not None else (0, 0)
        if frame["accepted"] and cfg is not None:
            merged = (own[0] | loads[0], own[1] | loads[1])
            if merged != own:
                frame["cfg"] = cfg.copy(iq_load=merged[0], skew_load=merged[1])
            loads = merged if frame["abandoned"] else (0, 0)
        else:
            loads = (own[0] | loads[0], own[1] | loads[1])

        if frame["accepted"] and not frame["abandoned"]:
            last_complete = frame
        previous = frame
    return [frame for frame in superframes if frame["accepted"] and not frame["abandoned"]]
