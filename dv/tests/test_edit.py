# Egress editing: VLAN policy, HSR tag and PRP trailer, padding

import frames
import kf_regmap as rm
import tshark_check
from kf_model import TmModel

CTRL = rm.RX_EN | rm.TX_EN | rm.TRUST
TAG_VID = 0x123


def vlan_ctrl(mode, remark=False):
    return CTRL | mode << rm.VLAN_SHIFT | (rm.PCP_REMARK if remark else 0)


def tagged(data):
    return data[12:14] == b"\x81\x00"


def test_model_matches_spec_example():
    # untagged 100-byte GOOSE from port 2 to interlink 8 in HSR mode, NODE_SEQ 0x0010, RED_ID 0xA
    model = TmModel()
    model.apb_write(rm.RED_CTRL, rm.MODE_HSR)
    model.apb_write(rm.HOLDOFF, 0)
    for number in range(0x10):
        model.rx_frame(2, frames.goose(100, 2, number), 1 << 8)
    assert model.apb_read(rm.NODE_SEQ) == (0x10, False)
    frame = frames.goose(100, 2, 0x10)
    model.rx_frame(2, frame, 1 << 8)
    out = model.expected()[8][-1]
    assert out == frame[:12] + bytes.fromhex("892FA05C001088B8") + frame[14:]
    assert len(out) == 106


def test_vlan_policies(bench, tmp_path):
    policies = {
        1: vlan_ctrl(rm.VLAN_KEEP),
        2: vlan_ctrl(rm.VLAN_TAG),
        3: vlan_ctrl(rm.VLAN_STRIP),
        4: vlan_ctrl(rm.VLAN_KEEP, remark=True),
        5: vlan_ctrl(rm.VLAN_TAG, remark=True),
        6: vlan_ctrl(rm.VLAN_STRIP, remark=True),
    }
    for port, ctrl in policies.items():
        bench.port_cfg(port, rm.PORT_CTRL, ctrl)
        bench.port_cfg(port, rm.DEFAULT, TAG_VID)
    bench.port_cfg(0, rm.DEFAULT, 4 << 12 | 1)
    sent = {}
    number = 0
    for size in (60, 61, 63, 64, 65, 100, 1500, 1524):
        for vlan in (None, (0, 1), (2, 0xFFE), (7, 0x456)):
            data = frames.plain(size, 0, number, tag=0x70, vlan=vlan)
            bench.tx(0, data, 0x07E)
            sent[data[6:12]] = (data, vlan)
            number += 1
    bench.settle()
    bench.run()
    bench.finish()

    problems = []
    egress = bench.egress()
    for port in policies:
        out = egress[port]
        decoded = tshark_check.decode(out, tmp_path / f"vlan{port}.pcap")
        for data, fields in zip(out, decoded):
            original, vlan = sent[data[6:12]]
            prio = vlan[0] if vlan else 4
            if port in (3, 6):
                expect = dict(pcp=None, length=max(60, len(original) - (4 if vlan else 0)))
            elif port == 1:
                expect = dict(pcp=vlan[0] if vlan else None, length=len(original))
            elif port == 4:
                expect = dict(pcp=prio if vlan else None, vid=vlan[1] if vlan else None)
            else:
                expect = dict(pcp=prio, vid=vlan[1] if vlan else TAG_VID, dei=False,
                              length=len(original) + (0 if vlan else 4))
            problems += [f"port {port} {data[6:12].hex()}: {text}" for text in tshark_check.mismatches(fields, **expect)]
        if len(out) != len(sent):
            problems.append(f"port {port}: {len(out)} of {len(sent)} frames")
    assert not problems, "\n".join(problems[:30])


def redundancy_setup(bench, mode):
    # tshark takes a PRP trailer only with LAN id A or B, so the changed id is tried in HSR mode
    bench.cfg(rm.RED_CTRL, mode)
    bench.cfg(rm.HOLDOFF, 0)
    bench.port_cfg(9, rm.PORT_CTRL, vlan_ctrl(rm.VLAN_TAG))
    bench.port_cfg(9, rm.DEFAULT, 0x0AB)
    bench.port_cfg(9, rm.RED_ID, red_id_of_9(mode))


def red_id_of_9(mode):
    return 0x5 if mode == rm.MODE_HSR else 0xB


def edge_traffic(bench):
    sent = []
    for number, size in enumerate((98, 120, 300, 1400)):
        data = frames.goose(size, 0, number, vlan=(3, 9) if number % 2 else None)
        bench.tx(0, data, 0x302)
        sent.append(data)
    for number, size in enumerate((60, 61, 1524)):
        data = frames.plain(size, 0, 10 + number, tag=0x71, vlan=(1, 2) if number == 0 else None)
        bench.tx(0, data, 0x302)
        sent.append(data)
    return sent


def check_inserted(bench, sent, mode, tmp_path):
    """Every interlink copy carries the node sequence number in send order and the port's id."""
    problems = []
    egress = bench.egress()
    for port, red_id in ((8, 0xA), (9, red_id_of_9(mode))):
        out = [data for data in egress[port] if data[6:10] == bytes.fromhex("024b4600")]
        decoded = tshark_check.decode(out, tmp_path / f"red{port}.pcap")
        if len(out) != len(sent):
            problems.append(f"port {port}: {len(out)} of {len(sent)} edge frames")
        for seq, (data, original, fields) in enumerate(zip(out, sent, decoded)):
            goose = original[12:14] != bytes.fromhex("88b5") and original[16:18] != bytes.fromhex("88b5")
            lsdu = len(data) - 14 - (4 if tagged(data) else 0)
            expect = {}
            if mode == rm.MODE_HSR:
                expect.update(hsr_seq=seq, hsr_path=red_id, hsr_lsdu=lsdu)
            elif goose:
                expect.update(prp_seq=seq, prp_lan=red_id, prp_lsdu=lsdu, prp_suffix=frames.PRP_SUFFIX)
            else:
                trailer = data[-6:]
                fields_seen = (int.from_bytes(trailer[:2], "big"), trailer[2] >> 4,
                               int.from_bytes(trailer[2:4], "big") & 0xFFF, trailer[4:].hex())
                if fields_seen != (seq, red_id, lsdu, "88fb"):
                    problems.append(f"port {port} frame {seq}: trailer {trailer.hex()}")
            if goose:
                expect.update(goose_sq=seq, malformed=False)
            if port == 9:
                expect.update(vid=original[14] << 8 & 0xF00 | original[15] if tagged(original) else 0x0AB)
            problems += [f"port {port} frame {seq}: {text}" for text in tshark_check.mismatches(fields, **expect)]
    assert not problems, "\n".join(problems[:30])


def test_hsr_insert_and_strip(bench, tmp_path):
    redundancy_setup(bench, rm.MODE_HSR)
    bench.port_cfg(3, rm.PORT_CTRL, vlan_ctrl(rm.VLAN_TAG, remark=True))
    bench.port_cfg(3, rm.DEFAULT, 0x333)
    sent = edge_traffic(bench)
    peer = []
    for number, size in enumerate((60, 100, 1500)):
        data = frames.with_hsr(frames.goose(None if size < 120 else size - 6, 0x20, number, vlan=(5, 3) if number == 1 else None),
                               0x4000 + number, 0xB)
        bench.tx(8, data, 0x20C)
        peer.append(data)
    bench.settle()
    bench.run()
    bench.finish()
    check_inserted(bench, sent, rm.MODE_HSR, tmp_path)

    # peer frames leave edge port 2 without their tag and pass interlink 9 unchanged
    egress = bench.egress()
    stripped = tshark_check.decode(egress[2], tmp_path / "strip.pcap")
    assert len(egress[2]) == len(peer)
    for fields in stripped:
        assert fields["hsr.sequence_nr"] is None and fields["goose.appid"] == 1 and not fields["malformed"]
    passed = [data for data in egress[9] if data in peer]
    assert passed == peer

    # toward a tagging edge port the HSR tag goes first, then the VLAN tag carries priority 6
    retagged = tshark_check.decode(egress[3], tmp_path / "retag.pcap")
    assert len(retagged) == len(peer)
    for data, fields in zip(peer, retagged):
        vid = 3 if tagged(data) else 0x333
        assert tshark_check.mismatches(fields, hsr_seq=None, pcp=6, vid=vid, goose_appid=1, malformed=False) == []


def test_prp_insert_and_strip(bench, tmp_path):
    redundancy_setup(bench, rm.MODE_PRP)
    sent = edge_traffic(bench)
    peer = []
    for number in range(3):
        data = frames.with_prp(frames.goose(None if number == 0 else 200 * number, 0x21, number,
                                            vlan=(5, 3) if number == 1 else None), 0x5000 + number, 0xA)
        bench.tx(9, data, 0x104)
        peer.append(data)
    bench.settle()
    bench.run()
    bench.finish()
    check_inserted(bench, sent, rm.MODE_PRP, tmp_path)

    egress = bench.egress()
    stripped = tshark_check.decode(egress[2], tmp_path / "strip.pcap")
    assert len(egress[2]) == len(peer)
    for fields in stripped:
        assert fields["prp.trailer.prp_sequence_nr"] is None and fields["goose.appid"] == 1
    passed = [data for data in egress[8] if data in peer]
    assert passed == peer


def test_strip_vlan_then_pad_then_trailer(bench):
    # a 60-byte tagged frame stripped toward an interlink is padded back to 60 before the trailer
    bench.cfg(rm.RED_CTRL, rm.MODE_PRP)
    bench.cfg(rm.HOLDOFF, 0)
    bench.port_cfg(8, rm.PORT_CTRL, vlan_ctrl(rm.VLAN_STRIP))
    bench.port_cfg(3, rm.PORT_CTRL, vlan_ctrl(rm.VLAN_STRIP))
    for number, size in enumerate((60, 61, 62, 63, 64, 65)):
        bench.tx(1, frames.plain(size, 1, number, tag=0x72, vlan=(6, 0x10)), 0x108)
    bench.settle()
    bench.run()
    bench.finish()
    assert all(len(data) == 66 for data in bench.model.expected()[8][:5])


def test_redundant_frames_pass_to_interlink_unchanged(bench):
    # Edge frames that already carry an HSR tag go to the interlinks as they are, with the
    # VLAN policy not applied, and lose the tag toward an edge port.
    bench.cfg(rm.RED_CTRL, rm.MODE_HSR)
    bench.cfg(rm.HOLDOFF, 0)
    bench.port_cfg(8, rm.PORT_CTRL, vlan_ctrl(rm.VLAN_TAG, remark=True))
    bench.port_cfg(9, rm.PORT_CTRL, vlan_ctrl(rm.VLAN_STRIP))
    originals = []
    for number, size in enumerate((60, 200, 1500)):
        data = frames.with_hsr(frames.plain(size, 4, number, tag=0x73, vlan=(2, 7) if number == 1 else None),
                               0x7000 + number, 0x3)
        bench.tx(4, data, 0x320)
        originals.append(data)
    # frames from one interlink without a tag get only the other interlink's VLAN policy
    for number in range(3):
        bench.tx(8, frames.plain(100 + number, 8, number, tag=0x74, vlan=(4, 8)), 0x200)
    bench.settle(node_seq=False)
    bench.run()
    bench.finish()
    egress = bench.egress()
    assert egress[8] == originals
    assert [data for data in egress[9] if data in originals] == originals


def test_prp_passes_to_interlink_unchanged(bench):
    bench.cfg(rm.RED_CTRL, rm.MODE_PRP)
    bench.cfg(rm.HOLDOFF, 0)
    bench.port_cfg(9, rm.PORT_CTRL, vlan_ctrl(rm.VLAN_TAG))
    originals = []
    for number, size in enumerate((54, 200, 1400)):
        data = frames.with_prp(frames.plain(size, 6, number, tag=0x75), 0x7100 + number, 0xA)
        bench.tx(6, data, 0x201)
        originals.append(data)
    bench.settle(node_seq=False)
    bench.run()
    bench.finish()
    assert bench.egress()[9] == originals


def test_headers_not_of_the_mode(bench):
    # In PRP mode an HSR tag is payload, and a trailer whose LSDU size does not match the
    # frame is payload too, so neither is stripped, and an edge frame carrying one gets a trailer.
    bench.cfg(rm.RED_CTRL, rm.MODE_PRP)
    bench.cfg(rm.HOLDOFF, 0)
    good = frames.with_prp(frames.goose(None, 0x23, 0), 0x2222, 0xA)
    wrong_size = good[:-4] + bytes([good[-4] ^ 0x01]) + good[-3:]
    hsr = frames.with_hsr(frames.goose(None, 0x23, 1), 0x2223, 0xA)
    for data in (wrong_size, hsr):
        bench.tx(8, data, 0x001)
    edge = frames.with_prp(frames.plain(120, 1, 0, tag=0x76), 0x2224, 0xB)
    bench.tx(1, edge[:-4] + bytes([edge[-4] ^ 0x02]) + edge[-3:], 0x100)
    bench.settle()
    bench.run()
    bench.finish()
    egress = bench.egress()
    assert egress[0] == [wrong_size, hsr]
    assert len(egress[8]) == 1 and len(egress[8][0]) == len(edge) + 6


def test_mode_off_leaves_headers(bench):
    # with RED_CTRL.MODE off nothing is recognized, inserted or stripped
    hsr = frames.with_hsr(frames.goose(None, 0x24, 0), 0x3000, 0xA)
    prp = frames.with_prp(frames.goose(None, 0x24, 1), 0x3001, 0xB)
    plain = frames.plain(64, 2, 0, tag=0x77)
    for data in (hsr, prp, plain):
        bench.tx(2, data, 0x301)
        bench.tx(8, data, 0x201)
    bench.settle()
    bench.run()
    bench.finish()
    egress = bench.egress()
    assert sorted(egress[9]) == sorted([hsr, prp, plain] * 2)
    assert sorted(egress[0]) == sorted([hsr, prp, plain] * 2)


def test_longest_frame_grows_by_ten(bench, tmp_path):
    # a 1,536-byte untagged edge frame gets a VLAN tag and an HSR tag, 1,546 bytes out
    bench.cfg(rm.MAX_LEN, 1536)
    bench.cfg(rm.RED_CTRL, rm.MODE_HSR)
    bench.cfg(rm.HOLDOFF, 0)
    bench.port_cfg(8, rm.PORT_CTRL, vlan_ctrl(rm.VLAN_TAG))
    bench.port_cfg(2, rm.PORT_CTRL, vlan_ctrl(rm.VLAN_TAG))
    data = frames.goose(1536, 0, 0)
    bench.tx(0, data, 0x104)
    bench.settle()
    bench.run()
    bench.finish()
    egress = bench.egress()
    assert [len(frame) for frame in egress[8]] == [1546]
    assert [len(frame) for frame in egress[2]] == [1540]
    fields = tshark_check.decode(egress[8], tmp_path / "long.pcap")[0]
    assert tshark_check.mismatches(fields, hsr_seq=0, hsr_lsdu=1546 - 18, pcp=6, malformed=False) == []


def test_sequence_numbers_from_several_ports(bench, tmp_path):
    # Eight edge ports at line rate to both HSR interlinks: every frame takes one number,
    # both copies carry it, and the numbers of each port follow the order of its last beats.
    # Across ports the pipeline order is free, so numbers are not compared there.
    bench.cfg(rm.RED_CTRL, rm.MODE_HSR)
    bench.cfg(rm.HOLDOFF, 0)
    total = 0
    for number in range(6):
        for port in range(rm.NUM_EDGE):
            size = 60 + 97 * port + 13 * number
            bench.tx(port, frames.plain(size, port, number, tag=0x78), 0x300)
            total += 1
    bench.settle()
    bench.run()
    bench.finish()

    completed = {}
    for record in bench.log.txq:
        completed[bench.stim.frame(record.port, record.index).data[6:12]] = (record.port, record.last)
    copies = {}
    for port in (8, 9):
        out = bench.egress()[port]
        decoded = tshark_check.decode(out, tmp_path / f"seq{port}.pcap")
        copies[port] = {data[6:12]: fields["hsr.sequence_nr"] for data, fields in zip(out, decoded)}
    assert copies[8] == copies[9]
    assert sorted(copies[8].values()) == list(range(total))
    by_number = sorted(copies[8].items(), key=lambda item: item[1])
    for port in range(rm.NUM_EDGE):
        ends = [completed[source][1] for source, _ in by_number if completed[source][0] == port]
        assert len(ends) == 6
        assert all(earlier < later for earlier, later in zip(ends, ends[1:])), f"numbers of port {port} out of arrival order"


def test_padded_trailer_with_high_sequence(bench):
    # Sequence numbers past 0xFF put a non-zero byte right after the padding of a short
    # frame, so the last pad byte and the first trailer byte are told apart.
    bench.cfg(rm.RED_CTRL, rm.MODE_PRP)
    bench.cfg(rm.HOLDOFF, 0)
    bench.port_cfg(8, rm.PORT_CTRL, vlan_ctrl(rm.VLAN_STRIP))
    for number in range(0x104):
        bench.tx(1, frames.plain(60, 1, number, tag=0x73, vlan=(6, 0x10)), 0x100)
    bench.settle()
    bench.run()
    bench.finish()
    sent = bench.model.expected()[8]
    assert len(sent) == 0x104 and all(len(data) == 66 for data in sent)
    assert sent[-1][-6:-4] == bytes([0x01, 0x03])
