import os


# SCO_SHARD=i/n keeps every n-th test from the i-th on
def pytest_collection_modifyitems(config, items):
    shard = os.environ.get("SCO_SHARD")
    if not shard:
        return
    index, count = (int(word) for word in shard.split("/"))
    kept = items[index::count]
    dropped = [item for item in items if item not in kept]
    if dropped:
        config.hook.pytest_deselected(items=dropped)
    items[:] = kept
