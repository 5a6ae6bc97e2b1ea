pzl_mf
------

To be written.
