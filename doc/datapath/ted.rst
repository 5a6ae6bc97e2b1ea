pzl_ted
-------

To be written.
