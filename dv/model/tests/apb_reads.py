"""Register values and records that a scene's last epoch reads back."""

from bsu_model import regs

from beat_lists import frames_of, valid


def final_reads(scene, head):
    """Read data of the last epoch by offset within the head's register block."""
    found = {}
    base = regs.head_address(head, 0)
    for access in scene.epochs[-1].apb:
        if access.kind == "R" and base <= access.addr < base + 0x100:
            found[access.addr - base] = access.data
    return found


def assert_two_frames_complete(scene, num_heads):
    """Both frames of every head complete without a head error or a drop,
    and every valid echo they carry leaves as a record."""
    irq = [access for access in scene.epochs[-1].apb
           if access.kind == "R" and access.addr == regs.IRQ_STATUS]
    assert len(irq) == 1
    for head in range(num_heads):
        assert [line[:2] for line in scene.stats[head][-1]] == \
            [(0, 0), (0, 0)]
        reads = final_reads(scene, head)
        assert reads[regs.FRAME_COUNT] == 2
        assert reads[regs.DROP_TOTAL] == 0
        for offset in regs.ERRORS:
            assert reads[offset] == 0
        assert not irq[0].data & 1 << (4 + head)
        assert irq[0].mask & 1 << (4 + head)
        echoes = sum(valid(pixel) for frame in
                     frames_of(scene.epochs[0].heads[head])
                     for pixel in frame)
        assert len(scene.records[head][-1]) == echoes
