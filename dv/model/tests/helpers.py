import numpy as np

from sco_model.build import Build
from sco_model.pipeline import DRAIN, Pipeline
from sco_model.stimulus import Frame


def frame(build, codes, valid=True, overrange=0, token=False):
    codes = np.resize(np.asarray(codes, dtype=np.int64), build.lanes)
    return Frame(valid=valid, codes=codes, overrange=overrange, token=token)


def idle(build, count=1):
    return [frame(build, 0, valid=False) for _ in range(count)]


def run(build, commands, level="datapath"):
    pipeline = Pipeline(build, level)
    return pipeline.run(list(commands) + idle(build, DRAIN))


def default_build():
    return Build(16, 12)
