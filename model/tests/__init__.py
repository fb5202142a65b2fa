import os
import sys

# The model modules import each other by plain name, as they do when run as scripts.
sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
