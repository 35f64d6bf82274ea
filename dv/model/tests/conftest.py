import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))


# Shards: BSU_SHARD=i/n keeps every n-th test from the i-th on, so that make
# can run the slow scene tests in n processes side by side.
def pytest_collection_modifyitems(config, items):
    shard = os.environ.get("BSU_SHARD")
    if not shard:
        return
    index, count = (int(part) for part in shard.split("/"))
    if not 0 <= index < count:
        raise ValueError(f"BSU_SHARD {shard} names no shard")
    kept = [item for number, item in enumerate(items) if number % count == index]
    config.hook.pytest_deselected(items=[item for item in items if item not in kept])
    items[:] = kept
