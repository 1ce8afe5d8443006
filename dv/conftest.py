# --- conftest.py: pytest set-up for every testbench ---------------------------

import sys
from pathlib import Path

# Test modules import the helpers of dv/common as common.*
DV = Path(__file__).resolve().parent
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))
