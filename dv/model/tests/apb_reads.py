"""Register values that a scene's last epoch reads back."""

from bsu_model import regs


def final_reads(scene, head):
    """Read data of the last epoch by offset within the head's register block."""
    found = {}
    base = regs.head_address(head, 0)
    for access in scene.epochs[-1].apb:
        if access.kind == "R" and base <= access.addr < base + 0x100:
            found[access.addr - base] = access.data
    return found
