#!/usr/bin/env python3
"""Scoreboard: compares what the testbench saw with the reference model."""

import os
import pickle
import sys
from collections import defaultdict

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "ref"))

import lg_fp as fp  # noqa: E402
import lg_ref as ref  # noqa: E402
import lg_case  # noqa: E402,F401  (needed to unpickle cases)

MAX_REPORT = 12


class Dump:
    def __init__(self, path):
        self.bursts = {}
        self.beats = []
        self.responses = {}
        self.stream = []
        self.completions = []
        self.table_results = []
        self.table_cycles = []
        self.measures = {}
        self.errors = []
        self.done = False
        self.marks = []
        self.logged_reads = []
        self.diagnosis = []
        self.submits = {}
        self.aborts = []
        self.abort_starts = []
        self.read_bursts = []
        self.overlaps = []
        self.spins = []
        self.first_writes = []
        self.register_reads = []
        with open(path) as f:
            for text in f:
                self.parse(text.split())

    def parse(self, w):
        if not w:
            return
        kind = w[0]
        if kind == "A":
            self.bursts[int(w[2])] = {"cycle": int(w[1]), "id": int(w[3]),
                                      "address": int(w[4], 16), "length": int(w[5])}
        elif kind == "W":
            self.beats.append((int(w[1]), int(w[2]), int(w[3]), int(w[4], 16), int(w[5], 16),
                               int(w[6], 16)))
        elif kind == "B":
            self.responses[int(w[2])] = (int(w[1]), int(w[4]))
        elif kind == "S":
            self.stream.append((int(w[1]), int(w[2], 16), int(w[3], 16), int(w[4]), int(w[5], 16)))
        elif kind == "C":
            raw = int(w[4], 16).to_bytes(32, "little")
            self.completions.append((int(w[1]), int(w[2]), int(w[3]), raw))
        elif kind == "T":
            self.table_results.append((int(w[2]), int(w[3]), int(w[4])))
            self.table_cycles.append((int(w[1]), int(w[2]), int(w[3])))
        elif kind == "M":
            self.measures[w[1]] = int(w[2])
        elif kind == "X":
            self.errors.append(" ".join(w[2:]))
        elif kind == "F":
            self.logged_reads.append((int(w[1]), int(w[2]), int(w[3], 16)))
        elif kind == "K":
            self.marks.append((int(w[1]), w[2]))
        elif kind == "G":
            self.diagnosis.append(" ".join(w[2:]))
        elif kind == "AB":
            self.aborts.append({"cycle": int(w[1]), "queue": int(w[2]), "time": int(w[3]),
                                "status": int(w[4], 16), "head": int(w[5], 16),
                                "tail": int(w[6], 16), "irq": int(w[7])})
        elif kind == "Q" and w[3] == "abort_start":
            self.abort_starts.append((int(w[1]), int(w[2])))
        elif kind == "Y":
            self.read_bursts.append((int(w[1]), int(w[4], 16)))
        elif kind == "J":
            self.submits[int(w[3], 16)] = int(w[1])
        elif kind == "TO":
            self.overlaps.append({"cycle": int(w[1]), "first": int(w[2], 16),
                                  "second": int(w[3], 16), "first_resp": int(w[4]),
                                  "second_resp": int(w[5]), "status_after": int(w[6], 16),
                                  "irq_after": int(w[7], 16), "status_final": int(w[8], 16),
                                  "info": int(w[9], 16)})
        elif kind == "DS":
            self.spins.append({"cycle": int(w[1]), "table": int(w[2]), "busy": int(w[3]),
                               "result": int(w[4]), "result_table": int(w[5]),
                               "retired": int(w[7], 16) << 32 | int(w[6], 16),
                               "irq": int(w[8], 16)})
        elif kind == "FW":
            self.first_writes.append((int(w[1]), int(w[2], 16), int(w[3]), int(w[4]), int(w[5])))
        elif kind == "R":
            self.register_reads.append((int(w[1]), int(w[2], 16), int(w[3], 16), int(w[4])))
        elif kind == "DONE":
            self.done = True


class Checker:
    def __init__(self, case, dump):
        self.case = case
        self.dump = dump
        self.failures = []
        self.checks = 0
        self.notes = []
        # Byte address -> list of (cycle, burst, value)
        self.written = defaultdict(list)
        for cycle, burst, _, address, strb, data in dump.beats:
            raw = data.to_bytes(64, "little")
            for b in range(64):
                if strb >> b & 1:
                    self.written[address + b].append((cycle, burst, raw[b]))
        self.claimed = set()
        self.updates = []
        # Generation named by each job's completion record around a measured ACTIVATE
        self.generations = {}

    def fail(self, message):
        self.failures.append(message)

    def expect(self, condition, message):
        self.checks += 1
        if not condition:
            self.fail(message)
        return condition

    def region(self, address, size):
        """Bytes of a region: (all written once, final bytes, bursts, any written)."""
        once = True
        touched = False
        out = bytearray(size)
        bursts = set()
        for i in range(size):
            hits = self.written.get(address + i)
            if not hits:
                once = False
                continue
            touched = True
            if len(hits) != 1:
                once = False
            out[i] = hits[-1][2]
            bursts.update(h[1] for h in hits)
        return once, bytes(out), bursts, touched

    def claim(self, address, size):
        for i in range(size):
            self.claimed.add(address + i)

    def run(self):
        d = self.dump
        for message in d.errors:
            self.fail("testbench: " + message)
        self.expect(d.done, "simulation did not reach the end of its script")
        self.check_table_commands()
        self.check_overlaps()
        self.check_define_spins()
        self.check_first_writes()
        records = self.completion_records()
        self.check_ring_ids()
        self.check_aborts()
        self.check_switch(records)
        packets = self.stream_packets()
        for record in self.case.jobs:
            self.check_job(record, records, packets)
        self.check_update_memory()
        self.check_leftover_packets(packets)
        self.check_identical()
        self.check_order()
        self.check_stray_writes()
        self.check_targets()
        return self.failures

    def check_table_commands(self):
        seen = self.dump.table_results
        want = self.case.table_results
        self.expect(len(seen) == len(want),
                    "%d table commands finished, %d issued" % (len(seen), len(want)))
        for i, ((op, t, result), (wop, wt, wresult)) in enumerate(zip(seen, want)):
            self.expect((op, t, result) == (wop, wt, wresult),
                        "table command %d (op %d, table %d): result %d, expected %d"
                        % (i, wop, wt, result, wresult))

    def check_overlaps(self):
        """A TBL_CMD write that meets a pending command answers SLVERR and changes nothing."""
        want = getattr(self.case, "overlaps", [])
        seen = self.dump.overlaps
        self.expect(len(seen) == len(want), "%d TBL_CMD overlaps logged, %d issued"
                    % (len(seen), len(want)))
        met = 0
        for number, (o, w) in enumerate(zip(seen, want)):
            name = "TBL_CMD %x then %x" % (w["first"], w["second"])
            first_table = w["first"] & 0x3F
            second_table = w["second"] & 0x3F
            first_result, second_result = w["results"]
            mask, refused, taken = w["info"]
            self.expect(o["first_resp"] == 0, "%s: first write answered %d" % (name, o["first_resp"]))
            # Bit 17 still clear after the second write: the first command had not finished
            pending = not o["irq_after"] >> 17 & 1
            met += pending
            if pending:
                self.expect(o["second_resp"] == 2,
                            "%s: second write answered %d while the first was pending "
                            "(TBL_CMD_STAT %x, IRQ_STATUS %x after it), expected SLVERR"
                            % (name, o["second_resp"], o["status_after"], o["irq_after"]))
            final_table = o["status_final"] >> 8 & 0x3F
            final_result = o["status_final"] >> 4 & 0xF
            if o["second_resp"] == 2:
                self.expect((final_table, final_result) == (first_table, first_result),
                            "%s: refused, but the last command shows table %d result %d, "
                            "expected table %d result %d" % (name, final_table, final_result,
                                                             first_table, first_result))
                self.expect(o["info"] & mask == refused,
                            "%s: refused, but TBL_INFO of table %d reads %x, expected %x under %x"
                            % (name, second_table, o["info"], refused, mask))
            elif o["second_resp"] == 0:
                self.expect((final_table, final_result) == (second_table, second_result),
                            "%s: taken, but the last command shows table %d result %d, "
                            "expected table %d result %d" % (name, final_table, final_result,
                                                             second_table, second_result))
                self.expect(o["info"] & mask == taken,
                            "%s: taken, but TBL_INFO of table %d reads %x, expected %x under %x"
                            % (name, second_table, o["info"], taken, mask))
            else:
                self.fail("%s: second write answered %d" % (name, o["second_resp"]))
        if want:
            self.dump.measures["tbl_cmd_overlaps_pending"] = met
            self.expect(met > 0, "no second TBL_CMD write met a pending command, so the "
                        "refusal was never tried")

    def check_define_spins(self):
        """A DEFINE taken by a slot whose count reached zero reports its retirement first."""
        want = getattr(self.case, "spins", [])
        seen = self.dump.spins
        self.expect(len(seen) == len(want), "%d repeated DEFINEs logged, %d issued"
                    % (len(seen), len(want)))
        busy = 0
        for s, t in zip(seen, want):
            busy += s["busy"]
            name = "DEFINE of table %d after %d BUSY answers" % (t, s["busy"])
            if not self.expect(s["result"] == 0 and s["result_table"] == t,
                               "%s: result %d for table %d, expected OK" % (name, s["result"],
                                                                            s["result_table"])):
                continue
            self.expect(s["retired"] >> t & 1,
                        "%s: taken, but RETIRED bit %d is clear (RETIRED %016x)"
                        % (name, t, s["retired"]))
            self.expect(s["irq"] >> 18 & 1, "%s: taken, but IRQ_STATUS bit 18 is clear (%x)"
                        % (name, s["irq"]))
        if want:
            self.dump.measures["define_busy_answers"] = busy
            self.expect(busy > 0, "every repeated DEFINE was taken at once, so none met a "
                        "slot still in use")

    def check_first_writes(self):
        for cycle, address, address_hs, data_hs, read_hs in self.dump.first_writes:
            self.expect(address_hs and data_hs, "write of %04x at cycle %d not accepted in the "
                        "first cycle after reset" % (address, cycle))

    def check_ring_ids(self):
        """Completion rings are written with AWID 2 only."""
        rings = getattr(self.case, "rings", [])
        wrong = set()
        for cycle, burst, awid, address, strb, data in self.dump.beats:
            if awid != 2 and strb and any(low <= address < high for _, low, high in rings):
                wrong.add((awid, address))
        self.expect(not wrong, "%d completion ring beats written with another AWID than 2, "
                    "first %s" % (len(wrong), sorted(wrong)[:3]))

    def completion_records(self):
        by_tag = defaultdict(list)
        for cycle, q, index, raw in self.dump.completions:
            rec = ref.parse_completion(raw)
            rec["cycle"] = cycle
            rec["ring_queue"] = q
            rec["raw"] = raw
            by_tag[rec["tag"]].append(rec)
        # Cycle of the completion record write, by tag
        self.record_writes = {}
        for q in self.case.queues.values():
            pass
        for cycle, burst, awid, address, strb, data in self.dump.beats:
            if awid != 2:
                continue
            raw = data.to_bytes(64, "little")
            for half in range(2):
                if (strb >> (32 * half)) & 0xFFFFFFFF == 0xFFFFFFFF:
                    tag = int.from_bytes(raw[32 * half:32 * half + 4], "little")
                    self.record_writes[tag] = (cycle, burst, raw[32 * half:32 * half + 32])
                    self.claim(address + 32 * half, 32)
        return by_tag

    def stream_packets(self):
        packets = {}
        order = defaultdict(list)
        beats = []
        for cycle, tuser, keep, last, data in self.dump.stream:
            beats.append((keep, data))
            if not last:
                continue
            q = tuser & 0xF
            tag = (tuser >> 8) & 0xFFFFFFFF
            bag = (tuser >> 40) & 0xFFFFFFFF
            self.expect((tuser >> 4) & 0xF == 0, "TUSER[7:4] not zero in packet of tag %x" % tag)
            payload = bytearray()
            for i, (k, dbeat) in enumerate(beats):
                raw = dbeat.to_bytes(64, "little")
                if i + 1 < len(beats):
                    self.expect(k == 2**64 - 1, "TKEEP %x before the last beat (tag %x bag %d)"
                                % (k, tag, bag))
                    payload += raw
                else:
                    valid = bin(k + 1).count("1") == 1 and k != 0
                    self.expect(valid, "TKEEP %x on the last beat is not contiguous from byte 0"
                                % k)
                    payload += raw[:bin(k).count("1")]
            key = (q, tag, bag)
            self.expect(key not in packets, "second packet for queue %d tag %x bag %d" % key)
            packets[key] = (bytes(payload), cycle)
            order[tag].append(bag)
            beats = []
        self.expect(not beats, "stream ended inside a packet")
        for tag, bags in order.items():
            self.expect(bags == sorted(bags), "stream packets of tag %x out of bag order: %s"
                        % (tag, bags[:20]))
        return packets

    def check_job(self, record, records, packets):
        job = record.job
        name = "job %x (queue %d)" % (job.tag, job.queue)
        found = records.get(job.tag, [])
        if record.record_lost:
            # The record write failed, so firmware never sees it; judge the attempt
            written = self.record_writes.get(job.tag)
            if not self.expect(written is not None, "%s: no completion record write" % name):
                return
            rec = ref.parse_completion(written[2])
            rec["ring_queue"] = job.queue
            found = [rec]
        if record.may_be_lost:
            self.ignore_job(job)
            if not found:
                return
        if not self.expect(len(found) == 1, "%s: %d completion records" % (name, len(found))):
            self.ignore_job(job)
            return
        rec = found[0]
        self.expect(rec["ring_queue"] == job.queue and rec["queue"] == job.queue,
                    "%s: record on ring %d names queue %d" % (name, rec["ring_queue"], rec["queue"]))
        self.expect(rec["table"] == job.table, "%s: record names table %d" % (name, rec["table"]))
        self.expect(rec["reserved0"] == 0 and rec["reserved1"] == bytes(12),
                    "%s: reserved record bytes not zero" % name)

        if record.expect_reject is not None:
            self.expect(rec["status"] == ref.CS_REJECTED and rec["reject_cause"] == record.expect_reject,
                        "%s: status %d cause %d, expected REJECTED cause %d"
                        % (name, rec["status"], rec["reject_cause"], record.expect_reject))
            self.expect(rec["generation"] == 0 and rec["gen_slot"] == 0,
                        "%s: REJECTED record names a generation" % name)
            self.check_no_bag_output(job, packets, name)
            return

        if job.op == ref.OP_UPDATE:
            self.check_update(record, rec, name)
            return

        table = None
        for slot, candidate in record.candidates:
            if candidate is not None and slot == rec["gen_slot"] and candidate.gen == rec["generation"]:
                table = candidate
        if not self.expect(table is not None,
                           "%s: used generation %d in slot %d, allowed %s"
                           % (name, rec["generation"], rec["gen_slot"],
                              [(c.gen if c else None, s) for s, c in record.candidates])):
            self.ignore_job(job)
            return

        outcomes = ref.evaluate_job(self.job_memory(record), job, table)
        # Bags that may see another version of a row updated meanwhile
        alt_mems = getattr(record, "alt_mems", [])
        size = ref.result_size(job, table)
        errored = 0
        bad_bags = []
        bursts = set()
        aborted = 0
        # An aborted job ends its framed bags, which are the first ones
        stopped = record.may_abort and rec["status"] == ref.CS_ABORTED
        if stopped:
            self.expect(self.abort_allowed(record),
                        "%s: ABORTED, but it was not admitted before an abort of its queue "
                        "(SQ_HEAD at the abort)" % name)
            self.expect(rec["bags"] <= job.bags, "%s: ABORTED record counts %d bags of %d"
                        % (name, rec["bags"], job.bags))
        for b, outcome in enumerate(outcomes):
            err_once, err_raw, err_bursts, err_touched = self.region(job.err_base + 16 * b, 16)
            self.claim(job.err_base + 16 * b, 16)
            bursts |= err_bursts
            if err_touched:
                ids = self.awids(job.err_base + 16 * b, 16)
                if ids != {1}:
                    bad_bags.append("bag %d: error record written with AWID %s, expected 1"
                                    % (b, sorted(ids, key=str)))
            if stopped and b >= rec["bags"]:
                if job.stream:
                    res_touched = packets.pop((job.queue, job.tag, b), None) is not None
                else:
                    res_touched = self.region(job.out_base + b * job.out_stride, size)[3]
                    self.claim(job.out_base + b * job.out_stride, size)
                if err_touched or res_touched:
                    bad_bags.append("bag %d: output written, but the ABORTED record counts "
                                    "only %d ended bags" % (b, rec["bags"]))
                continue
            if job.stream:
                packet = packets.pop((job.queue, job.tag, b), None)
                res_touched = packet is not None
                res_raw = packet[0] if packet else None
                res_once = True
                write_resp = 0
            else:
                address = job.out_base + b * job.out_stride
                res_once, res_raw, res_bursts, res_touched = self.region(address, size)
                write_resp = self.case.mem.write_resp(address, size)
                self.claim(address, size)
                bursts |= res_bursts
                if res_touched:
                    ids = self.awids(address, size)
                    if ids != {0}:
                        bad_bags.append("bag %d: result written with AWID %s, expected 0"
                                        % (b, sorted(ids, key=str)))
            if err_touched:
                errored += 1
                parsed = ref.parse_error_record(err_raw)
                ok = err_once and parsed["tag"] == job.tag and parsed["bag"] == b \
                    and parsed["queue"] == job.queue and parsed["reserved"] == 0
                legal = [e for e in outcome.errors + outcome.maybe
                         if e.matches(parsed["cause"], parsed["resp"], parsed["position"])]
                if getattr(record, "only_aborted", False):
                    legal = []
                if record.may_abort and parsed["cause"] == ref.EC_ABORTED:
                    legal = [True]
                    aborted += 1
                if parsed["cause"] == ref.EC_WRITE:
                    legal = [True] if (not outcome.errored and write_resp and not job.stream
                                       and parsed["resp"] == write_resp
                                       and parsed["position"] == 0) else []
                if not (ok and legal) or (res_touched and parsed["cause"] != ref.EC_WRITE):
                    bad_bags.append("bag %d: error record cause %d resp %d position %d%s, expected %s%s"
                                    % (b, parsed["cause"], parsed["resp"], parsed["position"],
                                       "" if ok else " (bad header or written twice)",
                                       "ABORTED" if getattr(record, "only_aborted", False)
                                       else self.describe(job, outcome),
                                       ", and a result was also sent" if res_touched else ""))
                continue
            if write_resp and not outcome.errored:
                bad_bags.append("bag %d: no WRITE error record for a failed result write" % b)
                continue
            if outcome.errored:
                bad_bags.append("bag %d: %s, expected error %s"
                                % (b, "result sent" if res_touched else "nothing written",
                                   self.describe(job, outcome)))
                continue
            if not res_touched:
                bad_bags.append("bag %d: no result and no error record" % b)
                continue
            if not res_once:
                bad_bags.append("bag %d: result bytes missing or written twice" % b)
                continue
            if job.stream and len(res_raw) != size:
                bad_bags.append("bag %d: packet of %d bytes, expected %d" % (b, len(res_raw), size))
                continue
            mismatch = ref.compare_result(job, outcome, res_raw)
            for other_mem in alt_mems:
                if not mismatch:
                    break
                other = ref.evaluate_bag(other_mem, job, table, b)
                if not other.errored and not ref.compare_result(job, other, res_raw):
                    mismatch = []
            if mismatch:
                width = 2 if job.out_bf16 else 4
                got = [int.from_bytes(res_raw[i * width:(i + 1) * width], "little") for i in mismatch[:4]]
                want = [ref.expected_elements(job, outcome)[i] for i in mismatch[:4]]
                bad_bags.append("bag %d (rows %s): elements %s got %s expected %s"
                                % (b, outcome.rows[:8], mismatch[:4],
                                   [hex(g) for g in got],
                                   [hex(x) if isinstance(x, int) else x for x in want]))
        self.checks += len(outcomes)
        for message in bad_bags[:MAX_REPORT]:
            self.fail("%s: %s" % (name, message))
        if len(bad_bags) > MAX_REPORT:
            self.fail("%s: %d more bags wrong" % (name, len(bad_bags) - MAX_REPORT))

        status = ref.CS_ERRORS if errored else ref.CS_OK
        if stopped or aborted:
            status = ref.CS_ABORTED
        self.expect(rec["status"] == status and rec["reject_cause"] == 0,
                    "%s: status %d cause %d, expected %d" % (name, rec["status"], rec["reject_cause"], status))
        self.expect(rec["bags"] == job.bags or record.may_abort,
                    "%s: record counts %d bags, job has %d" % (name, rec["bags"], job.bags))
        self.expect(rec["errored_bags"] == errored,
                    "%s: record counts %d errored bags, %d error records written"
                    % (name, rec["errored_bags"], errored))

        # Completion only after every write of the job has its response
        write = self.record_writes.get(job.tag)
        if self.expect(write is not None, "%s: completion record write not seen" % name):
            late = [n for n in bursts if n not in self.dump.responses
                    or self.dump.responses[n][0] >= write[0]]
            self.expect(not late, "%s: completion record written at cycle %d before the B "
                        "response of %d result or error bursts" % (name, write[0], len(late)))

    def awids(self, address, size):
        """Write IDs of every burst that wrote a byte of the range."""
        ids = set()
        for a in range(address, address + size):
            for _, burst, _ in self.written.get(a, []):
                ids.add(self.dump.bursts[burst]["id"] if burst in self.dump.bursts else None)
        return ids

    def write_counts(self, address, size):
        return {len(self.written.get(a, [])) for a in range(address, address + size)}

    def check_update(self, record, rec, name):
        """Error records, counts and status of one UPDATE job; memory is judged later."""
        job = record.job
        table = None
        for slot, candidate in record.candidates:
            if candidate is not None and slot == rec["gen_slot"] and candidate.gen == rec["generation"]:
                table = candidate
        if not self.expect(table is not None, "%s: used generation %d in slot %d" % (
                name, rec["generation"], rec["gen_slot"])):
            return
        indices = ref.classify_update(self.case.mem, job, table)
        aborted = record.may_abort and rec["status"] == ref.CS_ABORTED
        self.expect(aborted or not getattr(record, "must_abort", False),
                    "%s: status %d, expected ABORTED" % (name, rec["status"]))
        if aborted:
            self.expect(self.abort_allowed(record),
                        "%s: ABORTED, but it was not admitted before an abort of its queue "
                        "(SQ_HEAD at the abort)" % name)
        bad = []
        written = 0
        plan = []
        bursts = set()
        for index in indices:
            k = index.position
            address = job.err_base + 16 * k
            once, raw, err_bursts, touched = self.region(address, 16)
            self.claim(address, 16)
            bursts |= err_bursts
            applied = "yes" if index.applied else "no"
            if touched:
                written += 1
                parsed = ref.parse_error_record(raw)
                header = once and parsed["tag"] == job.tag and parsed["bag"] == k \
                    and parsed["queue"] == job.queue and parsed["reserved"] == 0
                legal = [e for e in index.records if e.matches(parsed["cause"], parsed["resp"],
                                                               parsed["position"])]
                if not legal and any(e.matches(parsed["cause"], parsed["resp"], parsed["position"])
                                     for e in index.maybe):
                    legal = [True]
                    applied = "no"
                # Pad and skipped indices never get a record, not even after an abort
                named = index.row is not None or index.records or index.maybe
                if aborted and named and (parsed["cause"], parsed["resp"], parsed["position"]) == \
                        (ref.EC_ABORTED, 0, 0):
                    legal = [True]
                    applied = "no"
                if not header:
                    bad.append("index %d: error record header %s, or record written twice"
                               % (k, raw.hex()))
                if not legal:
                    bad.append("index %d: error record cause %d resp %d position %d, expected %s"
                               % (k, parsed["cause"], parsed["resp"], parsed["position"],
                                  self.describe_update(index)))
                ids = self.awids(address, 16)
                if ids != {1}:
                    bad.append("index %d: error record written with AWID %s, expected 1"
                               % (k, sorted(ids, key=str)))
            elif index.records:
                if aborted:
                    applied = "unreached" if not index.applied else "maybe"
                else:
                    bad.append("index %d: no error record, expected %s"
                               % (k, self.describe_update(index)))
            elif aborted:
                applied = "maybe" if index.applied else "no"
            if index.row is not None and applied in ("yes", "maybe"):
                plan.append((k, index.row, applied == "maybe"))
        for message in bad[:MAX_REPORT]:
            self.fail("%s: %s" % (name, message))
        if len(bad) > MAX_REPORT:
            self.fail("%s: %d more indices wrong" % (name, len(bad) - MAX_REPORT))
        self.checks += len(indices)

        status, ended, errored = ref.update_completion(indices)
        if aborted:
            status = ref.CS_ABORTED
        self.expect(rec["status"] == status and rec["reject_cause"] == 0,
                    "%s: status %d cause %d, expected %d" % (name, rec["status"],
                                                             rec["reject_cause"], status))
        self.expect(rec["errored_bags"] == written,
                    "%s: record counts %d errored indices, %d error records written"
                    % (name, rec["errored_bags"], written))
        if aborted:
            # Indices the abort stopped before they ended get no record and are not counted
            open_indices = sum(1 for index in indices if not self.region(
                job.err_base + 16 * index.position, 16)[3])
            self.expect(written <= rec["bags"] <= written + open_indices,
                        "%s: record counts %d indices ended, %d have records and %d have none"
                        % (name, rec["bags"], written, open_indices))
        else:
            self.expect(rec["bags"] == ended and errored == written,
                        "%s: record counts %d indices ended and %d errored, expected %d and %d"
                        % (name, rec["bags"], rec["errored_bags"], ended, errored))
        unreached = job.num_indices - rec["bags"] if aborted else 0
        self.updates.append({"record": record, "name": name, "table": table, "plan": plan,
                             "unreached": unreached, "bursts": bursts})

    def describe_update(self, index):
        if not index.records:
            return "none"
        return " or ".join("cause %d resp %d" % (e.cause, e.resp) for e in index.records)

    def job_memory(self, record):
        """Memory a job reads: the host's image at its submission, with its own arrays."""
        view = getattr(record, "mem", None)
        if view is None:
            return self.case.mem
        job = record.job
        size = job.index_size
        arrays = [(job.idx_base, size * job.num_indices), (job.off_base, size * (job.bags + 1))]
        if job.wgt_base:
            arrays.append((job.wgt_base, 4 * job.num_indices))
        mem = ref.Memory()
        mem.funcs = view.funcs
        mem.errors = view.errors
        mem.lines = dict(view.lines)
        for address, length in arrays:
            first = address - address % 64
            for line in range(first, address + length, 64):
                mem.lines[line] = self.case.mem.line(line)
        return mem

    def epoch(self, cycle):
        return sum(1 for c, name in self.dump.marks if name == "reset" and c <= cycle)

    def abort_allowed(self, record):
        """The job was admitted before an abort of its queue: its ring slot is below SQ_HEAD."""
        job = record.job
        for a in self.dump.aborts:
            if a["queue"] == job.queue and self.epoch(a["cycle"]) == getattr(record, "epoch", 1) \
                    and (a["head"] - getattr(record, "ring_index", 0)) % 65536 in range(1, 32768):
                return True
        return False

    def check_aborts(self):
        """Every abort within 1,000 cycles of its Q_CMD write response, quiet, with its interrupt."""
        times = []
        for a in self.dump.aborts:
            q = a["queue"]
            starts = [c for c, n in self.dump.abort_starts if n == q and c <= a["cycle"]]
            if not self.expect(starts, "abort of queue %d: no Q_CMD write logged" % q):
                continue
            # The testbench counts from before the write, and its log lines come
            # a few reads after the state was seen, so both bound the time from above
            time = min(a["cycle"] - max(starts), a["time"])
            times.append(time)
            key = "abort_cycles_q%d" % q
            self.dump.measures[key] = max(time, self.dump.measures.get(key, 0))
            self.expect(time <= 1000, "abort of queue %d at cycle %d took %d cycles from the "
                        "Q_CMD write response, over the 1,000 allowed" % (q, a["cycle"], time))
            self.expect(a["status"] & 0x17 == 0x16,
                        "queue %d ABORTED with Q_STATUS %x: not quiet" % (q, a["status"]))
            self.expect(a["irq"] == 1, "queue %d ABORTED without IRQ_STATUS bit 19" % q)
        # A measurement under load needs the load to outlast the last abort
        loaded = getattr(self.case, "loaded_through_aborts", [])
        if loaded and self.dump.aborts:
            ends = [self.record_writes[t][0] for t in loaded if t in self.record_writes]
            self.expect(ends and max(ends) > max(a["cycle"] for a in self.dump.aborts),
                        "the other queues finished before the last abort")
        if times:
            self.dump.measures["abort_cycles_max"] = max(times)
            self.dump.measures["aborts"] = len(times)

    def check_switch(self, records):
        """Generation of each job against SQ_HEAD read before and after the ACTIVATE.

        A job below the first head was admitted before the command was written
        and must name the old generation, and a job at or above the second head
        was admitted after it finished and must name the new one. A job between
        the two may name either, but once a queue names the new generation its
        later jobs must name it too.
        """
        switch = getattr(self.case, "switch", None)
        if switch is None:
            return
        queues = switch["queues"]
        first = switch["first_read"]
        reads = self.dump.register_reads[first:first + 2 * len(queues)]
        if not self.expect(len(reads) == 2 * len(queues), "SQ_HEAD reads around the ACTIVATE "
                           "missing: %d of %d" % (len(reads), 2 * len(queues))):
            return
        counts = {switch["old"]: 0, switch["new"]: 0}
        for i, q in enumerate(queues):
            before = reads[i][2] & 0xFFFF
            after = reads[len(queues) + i][2] & 0xFFFF
            self.expect(all(r[3] == 0 for r in (reads[i], reads[len(queues) + i])),
                        "queue %d: SQ_HEAD read around the ACTIVATE answered an error" % q)
            jobs = sorted((r for r in self.case.jobs if r.job.queue == q
                           and r.epoch == switch["epoch"] and r.job.table == switch["table"]),
                          key=lambda r: r.ring_index)
            self.expect(0 < before < switch["submitted"][q],
                        "queue %d: SQ_HEAD %d before the ACTIVATE, so no job had been admitted "
                        "or none of the %d submitted was waiting" % (q, before, switch["submitted"][q]))
            self.expect(after < len(jobs), "queue %d: every job admitted by the end of the "
                        "ACTIVATE (SQ_HEAD %d)" % (q, after))
            switched = None
            for record in jobs:
                found = records.get(record.job.tag, [])
                if len(found) != 1:
                    continue
                generation = found[0]["generation"]
                self.generations[record.job.tag] = generation
                name = "job %x (queue %d, ring entry %d)" % (record.job.tag, q, record.ring_index)
                if generation in counts:
                    counts[generation] += 1
                if record.ring_index < before:
                    self.expect(generation == switch["old"], "%s: admitted before the ACTIVATE "
                                "(SQ_HEAD %d), names generation %d" % (name, before, generation))
                elif record.ring_index >= after:
                    self.expect(generation == switch["new"], "%s: admitted after the ACTIVATE "
                                "(SQ_HEAD %d), names generation %d" % (name, after, generation))
                if switched is not None:
                    self.expect(generation == switch["new"], "%s: names generation %d after job "
                                "%x of its queue named %d" % (name, generation, switched, switch["new"]))
                elif generation == switch["new"]:
                    switched = record.job.tag
        self.dump.measures["jobs_old_generation"] = counts[switch["old"]]
        self.dump.measures["jobs_new_generation"] = counts[switch["new"]]

    def measure_stall(self):
        """Delay of each queue's row reads caused by the ACTIVATE.

        The case runs its load three times with the same script timing: a
        control, a run with generation 1 moved to generation 2's rows, and the
        measured run with the ACTIVATE. Reads are the ARs of a queue's own rows
        in both generations, in cycles from the start of their run. The moved
        run must read at exactly the control's cycles, so that the new rows'
        addresses alone change nothing, and the measured run must do so up to
        the ACTIVATE. The stall of a queue is the largest delay of one of its
        reads in the window after the ACTIVATE against the same read of the
        control.
        """
        stall = getattr(self.case, "stall", None)
        switch = getattr(self.case, "switch", None)
        if stall is None:
            return
        length = stall["window"]
        marks = dict((name, cycle) for cycle, name in reversed(self.dump.marks))
        starts = [name + "_start" for name in stall["runs"]]
        switches = [name + "_switch" for name in stall["runs"][:-1]] + ["activate"]
        if not self.expect(switch is not None and all(n in marks for n in starts + switches),
                           "activation stall: marks or the measured ACTIVATE missing"):
            return
        bounds = [marks[n] for n in starts] + [float("inf")]
        offsets = [marks[s] - marks[b] for s, b in zip(switches, starts)]
        if not self.expect(len(set(offsets)) == 1, "activation stall: the switch comes %s cycles "
                           "after the start of the runs, so their timing differs" % offsets):
            return
        at = offsets[0]
        start = marks["activate"]
        m = self.dump.measures
        queue_of = {r.job.tag: r.job.queue for r in self.case.jobs}
        worst = 0
        for q, (old, new) in sorted(stall["regions"].items()):
            runs = []
            for low, high in zip(bounds, bounds[1:]):
                runs.append(sorted({(cycle - low, address) for cycle, number, address
                                    in self.dump.logged_reads
                                    if number in (old, new) and low <= cycle < high}))
            control, moved, measured = [[cycle for cycle, _ in reads] for reads in runs]
            if not self.expect(control and control[-1] >= at + length,
                               "queue %d: its row reads end within %d cycles of the switch, so "
                               "the load stopped" % (q, length)):
                continue
            differ = next((k for k, pair in enumerate(zip(control, moved)) if pair[0] != pair[1]),
                          None if len(control) == len(moved) else min(len(control), len(moved)))
            self.expect(differ is None, "queue %d: with generation 1 on generation 2's rows, row "
                        "read %s is at a different cycle, so the address alone changes the "
                        "timing" % (q, differ))
            ahead = sum(1 for cycle in control if cycle < at)
            self.expect(measured[:ahead] == control[:ahead], "queue %d: the measured run's row "
                        "reads differ from the control's before the ACTIVATE" % q)
            delays = [b - a for a, b in zip(control, measured) if at <= a < at + length]
            if not self.expect(delays, "queue %d: no row read after the switch to compare" % q):
                continue
            m["activation_delay_q%d" % q] = max(0, max(delays))
            worst = max(worst, max(delays))

            # Longest gaps after the switch, in both runs and over both generations
            for name, reads in (("gap_control_q%d", control), ("gap_activation_q%d", measured)):
                gaps = [b - a for a, b in zip(reads, reads[1:]) if a < at + length and b > at]
                m[name % q] = max(gaps) if gaps else 0

            # Generation 2 rows only after the ACTIVATE, generation 1 rows only
            # for jobs that name generation 1
            new_reads = [cycle for cycle, number, _ in self.dump.logged_reads
                         if number == new and cycle >= bounds[2]]
            self.expect(new_reads and min(new_reads) >= start,
                        "queue %d: generation %d row read at cycle %s, before the ACTIVATE at %d"
                        % (q, switch["new"], min(new_reads) if new_reads else None, start))
            self.expect(new_reads and min(new_reads) < start + length,
                        "queue %d: no generation %d row read in the %d cycles after the ACTIVATE"
                        % (q, switch["new"], length))
            ends = [self.record_writes[tag][0] for tag, generation in self.generations.items()
                    if generation == switch["old"] and tag in self.record_writes
                    and queue_of[tag] == q]
            late = [cycle for cycle, number, _ in self.dump.logged_reads
                    if number == old and cycle >= bounds[2] and (not ends or cycle > max(ends))]
            self.expect(not late, "queue %d: %d generation %d row reads after the last completion "
                        "record naming it, first at cycle %s"
                        % (q, len(late), switch["old"], late[0] if late else None))
        m["activation_stall"] = worst

    def check_identical(self):
        """Pairs of jobs that ran the same bags must give the same bytes."""
        for first, second in getattr(self.case, "identical", []):
            a, b = first.job, second.job
            size = ref.result_size(a, first.candidates[0][1])
            differ = [bag for bag in range(a.bags)
                      if self.region(a.out_base + bag * a.out_stride, size)[1]
                      != self.region(b.out_base + bag * b.out_stride, size)[1]]
            self.expect(not differ, "jobs %x and %x ran the same bags, results differ in bags %s"
                        % (a.tag, b.tag, differ[:8]))

    def derive_measures(self):
        """Read counts between marks, spans to completion records, ratios."""
        m = self.dump.measures
        marks = {}
        for cycle, name in self.dump.marks:
            marks.setdefault(name, cycle)
        for name, (low, high, start, stop) in getattr(self.case, "read_counts", {}).items():
            if not self.expect(self.dump.read_bursts, "%s: the read address log is empty" % name):
                continue
            if not self.expect(start in marks and stop in marks, "%s: marks %s, %s missing"
                               % (name, start, stop)):
                continue
            m[name] = sum(1 for cycle, address in self.dump.read_bursts
                          if low <= address < high and marks[start] <= cycle < marks[stop])
        for name, (count, lookups) in getattr(self.case, "hit_rates", {}).items():
            if count in m and lookups > 0:
                m[name] = 100.0 * (1 - m[count] / lookups)
        for name, (mark, tags) in getattr(self.case, "spans", {}).items():
            ends = [self.record_writes[t][0] for t in tags if t in self.record_writes]
            if self.expect(mark in marks and len(ends) == len(tags),
                           "%s: mark or completion records missing" % name):
                m[name] = max(ends) - marks[mark]
        # From the first row read after a mark to the last completion record
        for name, (low, high, mark, tags) in getattr(self.case, "read_spans", {}).items():
            reads = [cycle for cycle, address in self.dump.read_bursts
                     if low <= address < high and mark in marks and cycle >= marks[mark]]
            ends = [self.record_writes[t][0] for t in tags if t in self.record_writes]
            if self.expect(reads and len(ends) == len(tags),
                           "%s: row reads or completion records missing" % name):
                m[name] = max(ends) - min(reads) + 1
        for name, (slow, fast) in getattr(self.case, "ratios", {}).items():
            if slow in m and fast in m and m[fast] > 0:
                m[name] = 100.0 * (m[slow] - m[fast]) / m[fast]
        for name, (count, span) in getattr(self.case, "rates", {}).items():
            if self.expect(m.get(span, 0) > 0, "%s: span %s missing" % (name, span)):
                m[name] = 1000.0 * count / m[span]
        # Elements looked up over the 64 lanes' capacity in a span
        for name, (elements, span) in getattr(self.case, "lane_rates", {}).items():
            if self.expect(m.get(span, 0) > 0, "%s: span %s missing" % (name, span)):
                m[name] = 100.0 * elements / (64 * m[span])
        for name, (first, second) in getattr(self.case, "differences", {}).items():
            if self.expect(first in m and second in m, "%s: %s or %s missing" % (name, first, second)):
                m[name] = m[first] - m[second]

    def engine_memory(self):
        """Initial image with every accepted write beat applied in order."""
        if not hasattr(self, "_engine_mem"):
            mem = self.case.mem.fork()
            for cycle, burst, awid, address, strb, data in self.dump.beats:
                if self.case.mem.write_resp(address, 64):
                    continue
                raw = data.to_bytes(64, "little")
                mem.write(address, raw, [strb >> i & 1 for i in range(64)])
            self._engine_mem = mem
        return self._engine_mem

    def check_update_memory(self):
        """Rows and state words that UPDATE jobs wrote, against every legal order.

        Each index is applied in index order within its job. Jobs that the host
        saw complete before another was submitted come first; other jobs may
        interleave per row in any order. An index of an aborted job with no
        record may be applied or not.
        """
        if not self.updates:
            return
        engine = self.engine_memory()
        steps = defaultdict(list)
        for number, entry in enumerate(self.updates):
            table = entry["table"]
            for k, row, optional in entry["plan"]:
                steps[table.row_address(row)].append((number, k, row, optional))
        dropped_low = defaultdict(int)
        for address, group in sorted(steps.items()):
            entries = [self.updates[n] for n in sorted({n for n, _, _, _ in group})]
            table = entries[0]["table"]
            row = group[0][2]
            size = table.row_bytes
            self.claim(address, size)
            # State words by address; jobs may share one state array
            states = defaultdict(set)
            for n in sorted({n for n, _, _, _ in group}):
                job = self.updates[n]["record"].job
                if job.opt == ref.OPT_ADAGRAD:
                    states[ref.update_state_address(job, row)].add(n)
            for a in states:
                self.claim(a, 4)
            row_counts = self.write_counts(address, size)
            state_counts = {a: self.write_counts(a, 4) for a in states}
            ids = self.awids(address, size) | set().union(*[self.awids(a, 4) for a in states])
            self.expect(ids <= {3}, "row %d of table at %x: row or state written with AWID %s, "
                        "expected 3" % (row, table.base, sorted(ids, key=str)))
            want_row = engine.read(address, size)
            want_state = {a: engine.u(a, 4) for a in states}
            matches = []
            tried = 0
            for order in self.update_orders(group):
                tried += 1
                if tried > 5000:
                    break
                if len(row_counts) != 1 or row_counts != {len(order)}:
                    continue
                if any(state_counts[a] != {sum(1 for m, _, _, _ in order if m in jobs)}
                       for a, jobs in states.items()):
                    continue
                mem = self.case.mem.fork()
                sent = []
                for n, k, r, _ in order:
                    entry = self.updates[n]
                    sent.append((n, ref.update_row(mem, entry["record"].job, entry["table"], k, r)))
                if mem.read(address, size) != want_row:
                    continue
                if any(mem.u(a, 4) != want_state[a] for a in states):
                    continue
                # Every row and state write carries the value of its own step
                if not self.writes_match(address, [row for _, (row, _) in sent]):
                    continue
                if not all(self.writes_match(a, [state for n, (_, state) in sent if n in jobs])
                           for a, jobs in states.items()):
                    continue
                matches.append(order)
            self.checks += 1
            if tried > 5000:
                self.fail("row %d of table at %x: more than 5000 orders of its updates, the case "
                          "is too loose to check" % (row, table.base))
                continue
            if not matches:
                names = sorted({self.updates[n]["name"] for n, _, _, _ in group})
                self.fail("row %d of table at %x (%s): row %s and state %s after %s row writes "
                          "match no legal order of its %d updates"
                          % (row, table.base, ", ".join(names), want_row[:16].hex(),
                             {"%x" % a: "%08x" % v for a, v in want_state.items()},
                             sorted(row_counts), len(group)))
                continue
            for n in {n for n, _, _, _ in group}:
                lost = [len([1 for m, _, _, o in group if m == n]) - len([1 for m, _, _, _ in o2 if m == n])
                        for o2 in matches]
                dropped_low[n] += min(lost)
            # Completion only after the B responses of the job's own rows
            if len(entries) == 1:
                entry = entries[0]
                for a in [address + i for i in range(size)] + \
                        [a + i for a in states for i in range(4)]:
                    entry["bursts"].update(b for _, b, _ in self.written.get(a, []))
        for n, entry in enumerate(self.updates):
            # A row that surely lost an update needs an index that the abort stopped
            self.expect(dropped_low[n] <= entry["unreached"],
                        "%s: %d indices not ended by the abort, but %d rows lack an update "
                        "with no error record to say so" % (entry["name"], entry["unreached"],
                                                            dropped_low[n]))
            write = self.record_writes.get(entry["record"].job.tag)
            if write is not None:
                late = [b for b in entry["bursts"] if b not in self.dump.responses
                        or self.dump.responses[b][0] >= write[0]]
                self.expect(not late, "%s: completion record written at cycle %d before the B "
                            "response of %d of its writes" % (entry["name"], write[0], len(late)))

    def writes_match(self, address, values):
        for offset in range(len(values[0]) if values else 0):
            seen = [value for _, _, value in self.written.get(address + offset, [])]
            if seen != [v[offset] for v in values]:
                return False
        return True

    def update_orders(self, group):
        """Every order of one row's updates that keeps index order and host ordering."""
        by_job = defaultdict(list)
        for step in group:
            by_job[step[0]].append(step)
        jobs = sorted(by_job)
        tags = {n: self.updates[n]["record"].job.tag for n in jobs}

        def before(m, n):
            """Job m's record was written before job n was submitted."""
            if tags[m] in getattr(self.updates[n]["record"], "after", set()):
                return True
            written = self.record_writes.get(tags[m])
            submitted = self.dump.submits.get(tags[n])
            return written is not None and submitted is not None and written[0] < submitted

        def ready(n, taken):
            return all(taken[m] == len(by_job[m]) for m in jobs if m != n and before(m, n))

        def walk(taken, order):
            if all(taken[n] == len(by_job[n]) for n in jobs):
                yield list(order)
                return
            for n in jobs:
                if taken[n] == len(by_job[n]) or not ready(n, taken):
                    continue
                step = by_job[n][taken[n]]
                taken[n] += 1
                order.append(step)
                yield from walk(taken, order)
                order.pop()
                if step[3]:
                    yield from walk(taken, order)
                taken[n] -= 1

        yield from walk({n: 0 for n in jobs}, [])

    def describe(self, job, outcome):
        if outcome.errored:
            return " or ".join("cause %d resp %d position %s" % (e.cause, e.resp, e.position)
                               for e in outcome.errors)
        return "a result"

    def ignore_job(self, job):
        if job.op == ref.OP_UPDATE:
            # The job already failed; its records are not judged a second time as strays
            self.case.ignore.append((job.err_base, job.err_base + 16 * job.num_indices))
            return
        self.case.ignore.append((job.out_base, job.out_base + job.out_stride * job.bags + 64))
        self.case.ignore.append((job.err_base, job.err_base + 16 * job.bags))

    def check_no_bag_output(self, job, packets, name):
        for b in range(job.bags):
            _, _, _, t1 = self.region(job.err_base + 16 * b, 16)
            _, _, _, t2 = self.region(job.out_base + b * job.out_stride, 4)
            self.expect(not (t1 or t2 or (job.queue, job.tag, b) in packets),
                        "%s: REJECTED job wrote output for bag %d" % (name, b))

    def check_leftover_packets(self, packets):
        known = {(r.job.queue, r.job.tag) for r in self.case.jobs if r.may_be_lost}
        left = [k for k in packets if (k[0], k[1]) not in known]
        self.expect(not left, "%d stream packets that no bag expects, first %s" % (len(left), left[:3]))

    def check_stray_writes(self):
        stray = []
        for address in self.written:
            if address in self.claimed:
                continue
            if any(low <= address < high for low, high in self.case.ignore):
                continue
            stray.append(address)
        self.expect(not stray, "%d bytes written outside every result, error record and ring "
                    "entry, first at %s" % (len(stray), [hex(a) for a in sorted(stray)[:4]]))

    def check_order(self):
        """Completion order and reads that must follow a completion."""
        for kind, first, second in self.case.before:
            written = self.record_writes.get(first)
            if not self.expect(written is not None, "no completion record of job %x" % first):
                continue
            if kind == "record":
                other = self.record_writes.get(second)
                self.expect(other is not None and written[0] < other[0],
                            "completion record of job %x not written before that of job %x"
                            % (first, second))
            else:
                reads = [c for c, n, _ in self.dump.logged_reads if n == second]
                self.expect(reads and min(reads) > written[0],
                            "read of logged range %d at cycle %s, before the completion record "
                            "of job %x at cycle %d" % (second, min(reads) if reads else None,
                                                      first, written[0]))

    def check_targets(self):
        self.derive_measures()
        m = self.dump.measures
        if "row_beats" in m and m.get("row_cycles", 0) > 0:
            m["row_beat_percent"] = 100.0 * m["row_beats"] / (2 * m["row_cycles"])
        elements = getattr(self.case, "lane_elements", None)
        span = getattr(self.case, "lane_cycles", "row_cycles")
        if elements is not None and m.get(span, 0) > 0:
            m["reduction_percent"] = 100.0 * elements / (64 * m[span])
        self.measure_stall()
        marks = {name: cycle for cycle, name in self.dump.marks}
        if "activate" in marks:
            done = [cycle for cycle, op, _ in self.dump.table_cycles if op == 2 and cycle > marks["activate"]]
            if done:
                m["activation_cycles"] = done[0] - marks["activate"]
        for name, (relation, target) in self.case.targets.items():
            value = m.get(name)
            if not self.expect(value is not None, "measurement %s missing" % name):
                continue
            ok = value >= target if relation == ">=" else value <= target
            self.expect(ok, "%s = %s misses the target %s %s" % (name, round(value, 2), relation, target))


def main():
    directory = sys.argv[1]
    with open(os.path.join(directory, "case.pkl"), "rb") as f:
        case = pickle.load(f)
    dump_path = os.path.join(directory, "dump.txt")
    if not os.path.exists(dump_path):
        print("FAIL %s: no dump (simulation did not start)" % case.name)
        return 1
    checker = Checker(case, Dump(dump_path))
    failures = checker.run()
    for name, value in sorted(checker.dump.measures.items()):
        print("  %s = %s" % (name, round(value, 2) if isinstance(value, float) else value))
    if failures:
        print("FAIL %s: %d of %d checks failed" % (case.name, len(failures), checker.checks))
        for message in failures[:20]:
            print("    " + message)
        if len(failures) > 20:
            print("    ... %d more" % (len(failures) - 20))
        for text in checker.dump.diagnosis:
            print("    at the stop: " + text)
        return 1
    print("PASS %s: %d checks" % (case.name, checker.checks))
    return 0


if __name__ == "__main__":
    sys.exit(main())
