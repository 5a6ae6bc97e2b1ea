pzl_interp
----------

To be written.
