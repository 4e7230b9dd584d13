# Model test setup

import os
import sys

# Import the model as a package from dv/
sys.path.insert(0, os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..")))
